Unit interfaces
===============

This page fixes the channels between the units of ``ist_top``. The types are in
``ist_pkg``, the sizes in ``ist_cfg_pkg``, and ``ist_top`` shows every connection.
The architecture page explains why the units are cut this way.

General rules
-------------

Every ``valid``/``ready`` pair follows the AMBA rule: a transfer happens in a cycle
where both are high, ``valid`` and the payload stay stable until the transfer, and
``ready`` never depends combinationally on ``valid`` of the same channel. A channel
without ``ready`` must be taken in the cycle it is valid. A ``_start`` signal is a
one-cycle pulse that carries ``i_fence_op``, and the unit answers with exactly one
one-cycle ``_done`` pulse, at the earliest in the cycle after the start. Every unit
resets its control state with the synchronous active-low ``i_rst_n`` and comes out of
reset with every queue empty and every valid low.

Entries
-------

``ist_entry_t`` is one cached translation. ``vpn`` holds the input page number as it
was requested (address bits 49:12), ``ppn`` the page base with the bits below the page
size cleared, and ``size`` the effective page size that lookups compare at. The walker
normalises both fields, so a lookup builds the physical address with
``ist_entry_pa``. ``leaf_size`` is the first-stage leaf size (the G-stage leaf size for
G-only entries) that address fences compare at. In the native build ``leaf_size``
equals ``size``, ``stage`` is ``STG_S`` and the VMID fields are zero. A NAPOT leaf is
stored with ``size = SZ_64K`` and ``napot`` set in the L1s, and as the walked 4 KiB
piece (``size = SZ_4K``, ``napot`` set) in a slice.

``ist_key_match`` decides whether an entry answers a key. The page number is compared
above the entry size, the ASID unless the entry is global or G-only, the stage kind,
the modes of the stages that the entry has, the VMID (and in slice words its slot), and
the core number unless global mode is set. ``ist_fence_covers`` decides whether a fence
covers an entry.

``pbmt`` is the PBMT that a response carries. ``pbmt_first`` is set when the first-stage
leaf had PBMT not zero, and ``pbmt_g`` when some G-stage leaf that the walk used, for a
VS table page or for the final GPA, had PBMT not zero. Both sit above ``vpn``, so the
other fields keep their codeword bits. A slice takes a matching word or giant entry as
a miss when ``ist_pbmt_usable`` finds a flag set whose enable is clear in the probe's
status (``m_pbmte`` for the first stage of V = 0 and for the G stage, ``h_pbmte`` for the
VS stage), and the request then walks with its own enables. For example, a two-stage
entry whose VS leaf had PBMT = 0 and whose VS root table page had a G-stage leaf with
PBMT = 2 has ``pbmt_g`` set and answers only requests with ``m_pbmte`` set. The L1s do
not look at the flags, because a port fills its L1s only from answers to its own core,
and a core fences after it changes an enable.

Core port and router
--------------------

Each port shows, for every slice, whether it holds a miss-queue entry that waits for
that slice (``o_probe_req[s]``) and which probe it would send there (``o_probe[s]``,
the oldest waiting entry for that slice). The router runs one request, grant and
accept iteration per cycle and raises at most one bit of ``i_probe_accept`` per port.
The accepted entry is issued in that cycle. The port may change ``o_probe[s]`` in any
cycle, and the router samples it only together with the accept.

The router answers each port through ``i_res_valid``, ``i_res`` and ``o_res_ready``.
``o_res_ready`` is low only while the port's two-entry response buffer is full.
A result names the port and miss-queue entry that it answers. ``RES_ENTRY`` carries a
translation, which the port checks with ``ist_check_perm`` before it answers the core
and fills the L1. ``RES_FAULT`` carries the cause and, for guest-page faults, the GPA
and implicit-access flags. ``RES_RETRY`` tells the port to issue the same probe again.

A port answers some requests itself, two cycles after acceptance and without a probe:
a request that needs no translation, a VA that is not canonical for its first stage,
and a G-only request whose VA does not fit the G stage. The last one is a guest-page
fault with ``gpa`` zero.

The walker pool reads a miss-queue entry's full context through ``o_ctx_mq``, which
every port sees, and each port's ``o_ctx`` answers in the same cycle. A miss-queue
entry's context must stay unchanged until its result has been consumed.

Router and slices
-----------------

The router sends a probe to slice ``ist_slice_hash(vpn)`` (the low bits of it when
there are fewer than eight slices) over ``o_slice_probe_valid``, ``o_slice_probe`` and
``i_slice_probe_ready``. The probe is compared with the giant array's stored bits in
the router, and a matching giant word travels with it uncorrected. The slice decodes
and confirms it in S2 and S3 like a ninth way. When it finds a correctable error in
the giant word it uses the corrected word and sends ``ist_giant_fix_t`` with
``drop = 0``, and the router rewrites the entry from its own copy corrected. When the
word is uncorrectable, or the corrected word no longer matches the key, it sends
``drop = 1`` and the router invalidates the entry.

A slice answers hits on ``o_res_valid``, ``o_res`` and ``i_res_ready`` toward the router
and sends misses on ``o_miss_valid``, ``o_miss`` and ``i_miss_ready`` to the walker pool.
A probe with ``force_walk`` set is a miss without a lookup. A slice accepts a probe only
when it has room for the outcome, so the lookup pipeline never stalls.

The walker pool sends fills to the router on ``i_walk_fill_valid``, ``i_walk_fill`` and
``o_walk_fill_ready``. The router writes 1 GiB and 512 GiB leaves into the giant array
and sends the rest to the slice of their page number. A slice raises ``o_fill_busy``
from the cycle it accepts a fill until the fill's word has been written. The router's
``o_fill_idle`` is high when neither the router nor any slice holds an unwritten fill.

Walker pool
-----------

Slice misses enter the requester table, which has one slot per miss-queue entry
(``port * MISSQ_ENTRIES + mq``), so ``o_miss_ready`` may be low only for a cycle of
arbitration and never for lack of space. Answers leave on ``o_res_valid``, ``o_res``
and ``i_res_ready``, one per cycle.

In the full build the walker sends its A/D updates to ist_mem on ``o_mem_amo_valid``,
``o_mem_amo`` and ``i_mem_amo_ready``, each after a PMP request with ``write`` set for
the same address, and a walk has at most one of them outstanding. ``compare`` is the
PTE as read and ``swap`` the same PTE with A, or A and D, set. The walk compares
``data`` of the answer with ``compare`` before it goes on. The native build never
raises ``o_mem_amo_valid`` and never asks for a write check.

A walk decides its A/D updates from the request that started it, which the step
pipeline shows to the requester table as ``o_walk_own``. A new miss merges into a live,
open walk with a matching key, or parks behind it once the walk has decided its leaf,
only when ``ist_may_join`` allows it. That function lets a store or AMO with either ADUE
bit set join only a walk whose own request is a store or AMO with the same privilege,
V and status bits, and lets every other request join any walk. Otherwise the store
takes a free walk context and walks beside the others. We keep this rule because a
store that joined a load's walk would get the entry back with D clear and go round
again, and a stream of load walks on the page, kept going by fences between the loads,
could send it back without end. A store that finds D clear in an L1 or slice entry is
still sent back by its port's permission check as a forced walk, and that walk follows
the same rule. The assertion ``a_slot_joined`` checks that every merged or parked slot
may join its walk.

A walk's answer (``ist_walk_answer_t``) carries ``ad_fault`` (``ist_ad_fault_t``), which
says whether a fault came from the A/D update of the first-stage leaf (``first``, which
covers step 2 of a nested walk and the second read of its VS leaf) or of the final
G-stage leaf (``g``), and whether that update set A (``a``, from the leaf's A bit as the
walk last read it). The requester table checks each merged slot against it. A slot whose
access needs no bit of the update gets ``RES_ENTRY`` with the leaf when the walk has a
single stage. Otherwise it is not answered: the cycle after its answer is selected
(``sel_back``) it enters ``SLOT_REJOIN`` with its ``slot_alone_r`` bit set, goes to the
tail of the waiting queue as a slot of a broadcast-marked walk does, and at the head
starts a walk of its own without merging or parking. A load or fetch parked behind a
walk whose failed update set D alone (``walk_d_fail``: the walk's fault came from an
update with A already set) does the same when the walk ends, and a parked store probes
again. A walk sets A and D only for its own request, so the failure of a walk that a
slot walks alone is a failure of an update that the slot needs, and the slot takes that
fault. The assertion ``a_alone_once`` checks that no slot is sent back a second time.
Loads that keep meeting failing stores of their page therefore walk at most once more,
and a slot's alone bit is cleared only when a new miss takes the slot.

A walk checks every PTE with the PBMT enables of its own request, so a miss also merges
or parks only where ``ist_same_pbmte`` finds the enables of the walk's stages equal to
those of the walk's own request (``m_pbmte`` for the first stage of V = 0 and the G stage,
``h_pbmte`` for the VS stage). The assertion ``a_slot_same_pbmte`` checks it. The
GPA-to-HPA cache keeps the PBMT of each leaf, and a hit with PBMT not zero is used only
when the walk's ``m_pbmte`` is set. Otherwise the leaf is read again from memory, where
the PTE check gives the walk's guest-page fault. A walk that has passed a G-stage leaf
with PBMT not zero for one of its VS table pages fills no further first-stage walk-cache
entries, because a later walk that starts from such an entry would skip that leaf and
its own PBMTE check. So every G-stage leaf that a walk skips had PBMT = 0, and
``pbmt_g`` of its entry is complete.

The walk cache takes one lookup per cycle on ``i_lookup_valid`` and ``i_lookup`` and
answers exactly two cycles later on ``o_result_valid`` and ``o_result`` with the deepest
cached table. ``level`` is the level of the table that ``ppn`` points to (3 is the Sv48
root level, 0 the last). Fills arrive on ``i_fill_valid`` and ``i_fill`` and are never
refused. Each of the three caches registers a fill as it arrives and writes it in the
next cycle, so a lookup finds it from the second cycle after the fill. A fill that meets
a fence start or a running fence in either cycle is dropped.

In the full build the walk cache also holds the G-stage non-leaf cache
(``WC_G_ENTRIES``, 32) and the GPA-to-HPA cache (``WC_GPA_ENTRIES``, 64). Both are keyed
by ``ist_wcg_lookup_t``, whose ``gvpn`` is GPA bits 49:12, and each takes one lookup per
cycle and answers exactly two cycles later, like the first-stage cache. In the native
build their results stay invalid and their inputs must stay idle.

.. list-table::
   :header-rows: 1

   * - Channel
     - Type
     - Meaning
   * - ``i_g_lookup_valid``, ``i_g_lookup``
     - ``ist_wcg_lookup_t``
     - G-stage table lookup
   * - ``o_g_result_valid``, ``o_g_result``
     - ``ist_wc_result_t``
     - deepest cached G-stage table; ``level`` is the level of the table that ``ppn``
       points to (2 down to 0)
   * - ``i_g_fill_valid``, ``i_g_fill``
     - ``ist_wcg_fill_t``
     - G-stage table address, never refused
   * - ``i_gpa_lookup_valid``, ``i_gpa_lookup``
     - ``ist_wcg_lookup_t``
     - GPA-to-HPA lookup
   * - ``o_gpa_result_valid``, ``o_gpa_result``
     - ``ist_gpa_result_t``
     - G-stage leaf whose page holds the GPA: base PPN, size, NAPOT, G-stage R W X D, PBMT
   * - ``i_gpa_fill_valid``, ``i_gpa_fill``
     - ``ist_gpa_fill_t``
     - G-stage leaf with U and A set, ``ppn`` cleared below ``size``, never refused
   * - ``o_g_err``, ``o_gpa_err``
     - ``ist_err_t``
     - detections, array ``ARR_WC_G`` and ``ARR_WC_GPA``, index is the entry
   * - ``i_g_retire``, ``i_gpa_retire``
     - ``ist_retire_list_t``
     - retire lists of ``ARR_WC_G`` and ``ARR_WC_GPA``, instance 0, way 0
   * - ``i_g_inj``, ``i_gpa_inj``, ``o_g_inj_taken``, ``o_gpa_inj_taken``
     - ``ist_inj_t``
     - injection into the next fill or scrub, instance 0

A GPA-to-HPA entry matches the GPA bits above its ``size``. The walker chooses how it
fills a NAPOT leaf: with ``size = SZ_64K`` the entry serves the whole 64 KiB range, and
with ``size = SZ_4K`` only the walked page. When several entries match, either one may
answer. Both caches compare the core only in hart-local mode. A fill that arrives in the
cycle of a fence start, or while a fence runs, is dropped.

A fence start reaches all three caches, and ``o_fence_done`` pulses once the last of
them has finished its sweep. HFENCE.GVMA (``FK_GVMA``) drops every G-stage table of its
VMID, or of every VMID without one, whatever the address. In the GPA-to-HPA cache it
drops the leaves of its VMID that hold its GPA, or all of them without an address.
``FK_VMA`` and ``FK_VVMA`` leave both G-stage caches alone, but every fence form sweeps
all three caches and drops every word whose check bits show an error. While a fence
runs, a G-stage lookup that finds a correctable error answers a miss and drops the
word. For example, a 2 MiB leaf whose stored size reads 4 KiB escapes the compare of a
fence on another page of that 2 MiB range, and until the sweep reaches it the corrected
word would still confirm a lookup of its first page.

An injection flips codeword bits, numbered from bit 0 of the data word, with the check
bits (seven Hamming bits and the overall parity) above the data.

.. list-table::
   :header-rows: 1

   * - Field
     - first-stage table entry
     - G-stage table entry
     - GPA-to-HPA entry
   * - ``ppn``
     - 43:0
     - 43:0
     - 43:0
   * - ``pbmt``
     -
     -
     - 45:44
   * - G-stage D, X, W, R
     -
     -
     - 46, 47, 48, 49
   * - ``napot``
     -
     -
     - 50
   * - ``level`` or ``size``
     - 45:44
     - 45:44
     - 53:51
   * - ``core``
     - 48:46
     - 48:46
     - 56:54
   * - ``vmid``
     - 62:49
     - 62:49
     - 70:57
   * - ``asid``
     - 78:63
     -
     -
   * - ``s_mode`` or ``g_mode``
     - 79
     - 63
     - 71
   * - ``stage``
     - 81:80
     -
     -
   * - input or GPA bits
     - 110:82 (bits 49:21, cleared below the table)
     - 92:64 (bits 49:21, cleared below the table)
     - 109:72 (bits 49:12, cleared below the size)
   * - valid
     - 111
     - 93
     - 110
   * - check bits
     - 119:112
     - 101:94
     - 118:111

ist_pmp takes one request per cycle and answers exactly two cycles later. ``ok`` is
low when the access is denied by PMP for an S-mode access of that core, or when the
address lies outside every memory region of the PMA table, or when a write goes to a
region without atomics.

ist_mem takes reads on ``i_rd_valid``, ``i_rd`` and ``o_rd_ready`` and AtomicCompares
on ``i_amo_valid``, ``i_amo`` and ``o_amo_ready``. Ready is low while no AXI ID is
free. Reads and atomics share the sixteen IDs, and at most one of them is taken per
cycle, the atomic first, so ``o_rd_ready`` is low in a cycle where an atomic is taken.
At most four atomics (``AMO_SLOTS``) are outstanding. The native build never raises
``o_amo_ready``, and the walker must never raise ``i_amo_valid`` there. Responses leave
on ``o_rsp_valid`` and ``o_rsp`` and are always taken. ``o_busy[w]`` is high while walk
context ``w`` has an AXI transaction whose responses have not all arrived, or whose
answer is on ``o_rsp`` in that cycle.

A read answers with the 8-byte PTE, or with ``err`` set for SLVERR and DECERR. An
AtomicCompare answers once, with ``amo`` set, after both its R beat and its B response
have arrived, in either order. ``data`` is the old value of the PTE that R returned, so
the walker sees that the swap happened when ``data`` equals the compare value, and
``err`` is set when either response is SLVERR or DECERR. Its ID stays in use until
that answer.

The AXI fields of an AtomicCompare are given in the interface specification. The one
cycle in which ``rready`` and ``bready`` are low is the cycle in which an atomic whose
B came last is answered from its data slot, so the walker never sees two responses at
once.

``o_walk_active[w]`` is high while walk context ``w`` holds a walk, and
``o_walk_restart[w]`` pulses when a walk starts in it. A walk that a failed
AtomicCompare sends back to the root keeps its context and does not pulse it, and a
walk that a broadcast covers gives its context up (see Fences). ist_ras raises
``i_watchdog_expire[w]`` for one cycle when an active walk has run for the programmed
limit since its last start. The walker then answers every requester of that walk with
an access fault, frees the requesters, and keeps the context out of use until
``i_mem_busy[w]`` is low. A memory response for a context that no longer holds its walk
is dropped.

Fences
------

ist_shoot runs one fence at a time in three phases and drives ``o_fence_op`` stable
from the first start pulse until the last done.

1. ``o_walk_fence_start`` goes to the walker pool and the walk cache. The pool marks
   every walk that the fence could cover. A walk marked by a broadcast neither fills
   nor answers, and once its outstanding memory responses have returned it gives up
   its context. Its merged requesters go back to the tail of the waiting queue, one per
   cycle, behind every slot that was waiting already, and its parked requesters are
   told to probe again. The merged requesters are taken in round-robin order of their
   slots, so at most 127 other returning requesters (one fewer than the slots) go
   ahead of any one of them, and each is pushed onto the queue at most 129 cycles
   after its walk gives up the context (assertion ``a_rejoin_wait``). When they
   reach the head they merge, park or start a walk as any new miss does (a slot that
   walks alone starts one), so a
   requester pays one more wait for a walker and one more walk for each covering
   fence. A marked walk takes no new merges. The pool counts a
   broadcast in the cycle of its start pulse. The pool holds back every fill from the start pulse until its done pulse, and it
   pulses ``o_fence_done`` once no fill of its own is pending and ``i_fill_idle`` is
   high. The walk cache invalidates what the fence covers, and every entry whose check
   bits show an error, and pulses its done.
2. ``o_array_fence_start`` goes to the router, the slices and, in the full build, the
   slot table. The router invalidates the covered giant entries and every giant entry
   with a check-bit error. A fence for which ``ist_fence_by_slot`` holds (every
   HFENCE.VVMA and HFENCE.GVMA, with or without a VMID, address or ASID) retires slots
   in the slot table on the start pulse, the VMID's own slot when the fence names a
   VMID and every live slot when it does not. Each slice pulses its done in the next
   cycle without reading anything. A native slice does the same, because the native
   build keeps no guest words. For any other fence a slice first lets its
   pipeline drain of fills, then holds probes and fills and invalidates the covered
   words (one read and one write of the 4 KiB and 2 MiB sets for an address fence, a
   blind write of every word for a fence without address or ASID, and a read and write
   of every set for a fence with an ASID and no address). The giant array counts a
   broadcast in the cycle of its done pulse, and a slice in the cycle in which it sets
   its done pulse, which is after its last fence write.
3. ``o_port_fence_start`` goes to every port. A port invalidates its covered L1 entries
   when the fence is a broadcast or was issued by its own core, and marks every
   miss-queue entry in flight that the fence could cover. A local fence mark stops the
   L1 fill of the result. A broadcast mark drops the result and issues the probe again
   only when the result is older than the broadcast, as described under broadcast
   counts below. Every port counts a broadcast in the cycle of its start pulse. Ports
   that are not targets pulse done at once.

The operation's ``cores`` field holds the cores whose fences it carries, and
``by_core`` is set for a local operation that started in hart-local mode. With
``by_core`` set, ``ist_fence_covers`` and the walk caches' own compares also need the
entry's ``core`` (the walk key's core, for a walk in flight) to be in ``cores``. The
ports receive the operation with ``by_core`` clear. An operation of kind ``FK_ALL``
comes only from a CTRL write that sets GLOBAL. It covers every entry of every stage in
every unit, runs as a local operation with every port as a target, and has no member
fence to acknowledge. ist_shoot drives ``o_global_mode`` to the other units, and it
rises in the cycle after that operation completes.

The operation comes from one of four places, chosen when the sequencer is idle: the
mode flush first, then the local pick, the APB queue head or the IOMMU queue head in
turn (``last_kind_r`` holds the kind that ran last). The IOMMU queue lives in
``ist_shoot_iommu``, which gives the sequencer ``o_cmd_valid`` and ``o_cmd_op`` for its
head and takes ``i_cmd_finish`` when that operation has passed phase 3. A head with the
reserved FORM is never offered and leaves the queue in the cycle it reaches the head.
The completion is registered, so it goes out in the cycle after the entry leaves the
queue, and it is gated by both resets. ``silent_r`` counts the oldest entries whose
completion an IOMMU reset has dropped. It is loaded with the occupancy in every cycle of
an IOMMU reset and counts down as entries leave.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction at ist_shoot_iommu
     - Meaning
   * - ``o_cmd_valid``
     - out
     - the queue head can run (FORM 0, 1 or 2)
   * - ``o_cmd_op``
     - out
     - the head as an ``ist_fence_op_t`` with ``broadcast`` set
   * - ``i_cmd_finish``
     - in
     - the head's operation had its last port done this cycle
   * - ``o_count``, ``o_accepted``, ``o_errors``
     - out
     - IOMMU_STATUS, IOMMU_ACCEPTED and IOMMU_ERRORS

Walks that start after the flush has marked the pool are ordinary hart-local walks,
and their fills can land in a slice set or the giant array after the flush has
cleared it. If fill placement kept comparing the core, two cores that walk one page
during the switch would leave two words for it, and once the core compare is off a
probe would hit both. Slices and the giant array therefore place fills without the
core compare from the CTRL write on (``i_ctrl_global_mode``), while probes compare
the core until ``o_global_mode`` rises. A fill in that window replaces another core's
word for its page, which costs that core a walk, and no key finds two words of one
way group when global mode takes effect.

A walk could cover an address fence when the fence page agrees with the walk's page at
the page size of the level that the walk is reading, and a miss-queue entry when they
agree at the largest page size of the entry's translation mode. Both also need the
stage kind and the ASID and VMID filters of ``ist_fence_covers`` to agree. The walk's
G bit, taken from the PTEs it has read so far, counts as the entry's, so an ASID
broadcast passes over a walk that has already found a global table.

A broadcast that could cover a walk is not always a covering one, because the page is
only known at the leaf. Take a walk for 0x4_2d9f_d208 that reads its Sv48 root when a
command for 0x5_33e9_8380 arrives. Both addresses lie in one 512 GiB page but in
different 4 KiB pages, so the command covers the walk only if the walk finds a 512 GiB
leaf. We therefore mark a walk at once only when the command covers it at 4 KiB and
names no ASID, or the walk has already decided its answer. Otherwise the walk keeps
running as a suspect with the smallest page size that the command covers. A command
with an ASID also waits for the leaf, because it passes over a global page, and the
suspect remembers whether any of its commands had no ASID. A suspect is marked when it
decides an answer for a page at least that large (a leaf of that size, or a page fault
at a level of that size) that is not global, or global when one of its commands had no
ASID. It is cleared as soon as it reaches a level whose pages are smaller, or reads a
global table while all of its commands had an ASID. Guest-page and access faults count
as the largest page.

A FORM 2 broadcast with an address (``FK_GVMA`` with ``has_addr``) names a guest
physical page, and a nested walk is covered only through the G-stage translations it
has used. Each walk keeps the GPA page and G-stage leaf size of the translation it used
for each VS table page (``g_used``, one per VS level) and of its current GPA once the
leaf is known (``g_known``), which for a decided leaf is the final GPA. The command
marks the walk when its page lies in one of those translations, compared at that
translation's leaf size, because a command covers every G-stage leaf that contains its
GPA. For example, a walk whose final GPA 0x4020_3000 sits in a 2 MiB G-stage leaf is
marked by a command for 0x4030_0000 and not by one for 0x4060_0000. A walk that has
decided a fault on a G-stage PTE is compared at the page size of that PTE's level.

A G-stage lookup or read in flight at the start pulse may bring back a leaf that the
command covers, and the walk cannot tell until it arrives. Such a walk becomes a G-stage
suspect with the smallest page size at which the command page and its GPA agree (up to
the size of the root level for a lookup, or of the level being read). When the lookup
or read returns, a leaf of at least that size, a fault or an error marks the walk, and
anything else clears the suspect. That read fills no walk cache, because it may come
back after the command has completed and the caches would then keep the old leaf for
the restarted walk. Later reads start after the pulse and are new. Slice
and L1 entries hold no GPA, so phase 2 still drops the VMID's slice entries and every
port still marks every two-stage miss of the VMID. A local HFENCE.GVMA with an address
keeps the wider rule and marks every two-stage walk of its VMID no-fill, which costs
those walks nothing but their fill.

The ports apply the same rule to results. A fault result carries the size of the page
that it answers for in ``entry.leaf_size`` (the level of a page fault, the leaf of a
permission fault, and 512 GiB otherwise), and a broadcast mark applies to a result only
when that size is at least the smallest one at which the broadcast covers the entry. A
stream of commands for other pages in the same region therefore never costs a walk a
restart or a second walk.

Broadcast counts
----------------

A broadcast that covers a page must drop a result only when that result was read
before the broadcast reached the state it came from. Dropping every covered result in
flight would also drop the answer of a walk that the same broadcast had already sent
back to walk again, so one broadcast could cost a request two walks, and a steady stream of
covering broadcasts could starve it. Each result therefore says how many broadcasts
its source had finished when it was read, and the port compares that count with the
broadcast that marked the entry.

The walker pool, every slice, the giant array and every port count broadcasts modulo
``2**SEEN_W`` from reset, each at the point given in the phase list above. Only one
fence runs at a time, so the pool's count is at most one ahead of a slice's or the
giant array's, and theirs at most one ahead of a port's. ``ist_result_t.seen``
(``ist_seen_t``) carries the count and a ``too_old`` flag.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Result
     - ``seen``
   * - Walk answer (leaf or fault)
     - The walk's count, which is the pool's count whenever the walk can answer (see
       below). Every merged requester gets the walk's value when its answer is taken.
   * - Slice hit
     - The older of the slice's count in the S1 cycle of the probe and the giant
       array's count in the cycle that the probe crossed the router.
   * - Giant hit, answered by the slice
     - The same value as a slice hit.
   * - Retry, bad address and watchdog faults
     - The pool's count when the answer is chosen, because no translation was read.

A walk takes the pool's count when it starts, including a broadcast whose start pulse
is in that cycle, and it takes the new count at the start pulse of every broadcast that
does not cover it. A walk that a broadcast covers is either marked, and then never
answers, or a suspect. A suspect keeps its count, and when it clears without a mark it
takes the pool's count, because by then every broadcast since its count is known not
to cover it. The walk caches invalidate on the start pulse, so a walk that a broadcast
passes over has read nothing that the broadcast covers, and nothing it reads later is
older. Every walk that can answer therefore carries exactly the pool's count, however
many broadcasts it has outlived and however long memory stalls it. A stream of
broadcasts for other pages never ages a walk's answer, and the port drops it only when
a broadcast marked the entry after the answer was taken.

No unit sets ``too_old`` any more. The field stays in ``ist_seen_t`` and a port still
drops every result that carries it. The port also stops comparing a mark once
``SEEN_MARK_LIMIT`` broadcasts have followed it, and the mark then drops only
``too_old`` results. A result
waits only in short queues (the walker's answer queue, a slice result queue, the
crossbar and the port buffer), while the sequencer needs at least eight cycles for each
broadcast, so a result that is not ``too_old`` reaches the port with a count between one
ahead of the port's and ``SEEN_MARK_LIMIT - 1`` behind it. Within that window a modular
compare of ``SEEN_W`` bits is exact. The window rests on these queue lengths rather than
on a proof, and the port asserts it for every result.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Parameter (``ist_pkg``)
     - Value
     - Use
   * - ``SEEN_W``
     - 6
     - Width of every broadcast count
   * - ``SEEN_MARK_LIMIT``
     - 24
     - Broadcasts after which a port mark drops only ``too_old`` results

A port keeps, for each miss-queue entry and each page size (4 KiB, 64 KiB, 2 MiB,
1 GiB, 512 GiB), the number of the newest broadcast that covers the entry at that size
or a smaller one. The number of the marking broadcast is the port's count after it is
counted. A result for a page of size z is dropped, and the probe issued again, when the
mark for z is set and the result is ``too_old``, or the mark is still compared and the
result's count is older than the mark (the difference of the two counts, taken as a
signed ``SEEN_W``-bit number, is negative). A result at the head of the port buffer in
the cycle of the port start pulse meets the new mark in that cycle. A local fence never
drops a result, so counts play no part in it.

Take a walk for page P that broadcast 5 marks in phase 1 while the slice sweep of
that broadcast runs for 200 cycles. The walk gives up its context, its requester gets
a new walk that takes count 5 (or more, if further broadcasts pass it over), and the
answer waits in the port buffer when phase 3 marks the entry with number 5. The result
is not older than the mark, so the port keeps it. A slice hit on P read before the
slice's phase 2 carries count 4 and is dropped, and its reissued probe either hits a
word filled after the sweep (count 5) or walks.

The following invariants carry assertions. The walker pool checks that every live walk
that is neither marked nor a suspect carries exactly the pool's count and is not
``too_old``, that a walk takes the pool's count when it starts, that a walk gives up
its context only while it is marked, and that a G-stage suspect exists only while its
lookup or read is in flight. A slice checks that its count changes only with its done
pulse of a broadcast. A port checks that every result that is not ``too_old`` arrives
with a count in the window above, and that a mark that is still compared is less than
``SEEN_MARK_LIMIT`` behind the port's count.

VMID slots
----------

In the full build ``ist_shoot_slots`` keeps 32 slots, each free, live or retired, and
drives the live mappings to every port and slice as ``ist_slot_view_t`` (a live bit
and a VMID per slot). Live VMIDs are unique, and ``ist_slot_find`` returns the live
slot of a VMID. The native build has no slot table, drives the view and every
pending sweep to zero, and leaves the slot logic of the ports and slices idle.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Direction
     - Meaning
   * - ``i_req_valid[p]``, ``i_req_vmid[p]``
     - port to table
     - port ``p`` has a guest miss whose VMID has no live slot
   * - ``i_port_held[p]``
     - port to table
     - slots carried by issued guest probes of port ``p`` whose results are not yet
       consumed
   * - ``i_port_running[p]``
     - port to table
     - slot of the VMID of the core's latest translated request, when that was a guest
       request
   * - ``o_view``
     - table to ports and slices
     - live mappings
   * - ``o_sweep_pending[s]``
     - table to slice
     - retired slots that slice ``s`` has still to sweep
   * - ``i_sweep_done[s]``, ``i_sweep_mask[s]``
     - slice to table
     - one-cycle pulse at the end of a sweep pass, with the slots that the pass swept

The table takes one port request per cycle in round-robin order. When the VMID is
already live it does nothing, because the request is registered at the port and the
VMID may have been mapped for another port meanwhile. Otherwise it maps the lowest
free slot. With no slot free it retires the least recently used live slot that no
port runs, preferring slots that no port holds. It does so only while fewer unheld
slots are retired than ports ask, so one waiting port never empties the table. A
retired slot that a port holds is not counted, because the walk behind it may wait on
memory until the asking port has been served (the late-fill case of the design review
does exactly that). Use order is kept as a 32 by 32 matrix, and every slot that a port
runs or holds moves ahead of the others in every cycle. The port keeps asking until
its VMID is live, and each port asks for the VMID of its oldest miss without a slot.

A slot is retired on the array start pulse of a guest fence for its VMID or of a guest
fence without a VMID, or as a victim. A retired slot sets a pending sweep for every
slice, and it becomes free in the first cycle in which no slice has its sweep pending
and no port holds it. A guest fence without a VMID can retire all 32 slots in one cycle.
The slices then sweep them together, so every slot that no port holds becomes free in
the same cycle, and the table maps them again one per cycle in round-robin order of the
asking ports.

A port looks up the VMID of every guest request in its lookup cycle and keeps the
slot in the miss-queue entry's key. A guest entry is offered to the router only while
its slot is live and maps its VMID. The oldest entry without such a slot is looked up
again each cycle, and if its VMID has no live slot the port asks for one. A slice compares
the probe's slot and VMID with the word, and answers a guest hit only while the
probe's slot is live and maps the probe's VMID. A fill takes the live slot of its
VMID when the slice accepts it, and its word is valid only when that slot is still
live and maps the VMID in the cycle of the write. Otherwise the way that the fill was
given is written with an invalid word, and the overlapping words that the fill would
have replaced are cleared as well. The slot check only decides the valid bit and its
check bits, so it stays off the slice's write mask.

A slice sweeps in passes. A pass starts when the slice is idle in its sweep and some
slot is pending, and it takes every pending slot as its mask, so one pass serves any
number of retirements made before it started. A slot retired while a pass runs waits
for the next pass, so a slot is free at most two passes after its retirement. It reads both groups of
every set and invalidates each guest word whose slot is in the mask, and every word
with an uncorrectable error. Invalidations wait in a four-entry queue, and a read is
issued only when the queue has room for every sweep read in flight. The sweep takes one
S1 cycle in four from probes and any S1 cycle that nothing else wants. A fill written
to a queued way after its read holds a live word and is taken out of the queued write.

Errors and injection
--------------------

Every array reports each detection on its ``ist_err_t`` output for one cycle. A word
with a correctable error is reported once until its scrub has been written. ist_ras
drives one ``ist_inj_t`` per array kind. When ``armed`` is set and ``inst`` names the
instance, the next word that the instance fills (or, in a walk cache, scrubs) has
codeword bit ``bit0`` (and ``bit1`` when ``two`` is set) inverted, and the instance
pulses its ``inj_taken``.
Codeword bits count the data bits first and then the check bits.

A report with ``stuck`` set names a word whose corrected error came back after its
scrub, or an L1 entry that failed again after the refill that followed its last drop,
and the array has already dropped that word. ist_ras then puts the word into the
retire list of its array kind and drives the list on ``o_retire[a]``
(``ist_retire_list_t``, four entries of instance, index and way) from two cycles after
the report. Every instance of the array reads the whole list and picks out its own
entries with ``ist_retired``. A listed word must never be picked by a fill or answer a
lookup, and errors found in it are not reported. The slices, the giant array, the
L1s and the three walk caches do this today, and the walk caches read theirs on
``i_retire``, ``i_g_retire`` and ``i_gpa_retire``.
