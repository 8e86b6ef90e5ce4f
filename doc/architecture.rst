Architecture
============

Isiolo-TLB translates addresses for a cluster of eight RV64 cores. Each core has its
own port with a private instruction TLB and data TLB. A miss crosses a router to one of
eight L2 slices, a slice miss goes to a pool of sixteen walkers, and the walkers read
page tables over one AXI4 master. A shoot engine carries out the cores' fences and a
memory-mapped broadcast invalidation, and a RAS unit logs errors and drives recovery.
The block has one clock (2.5 ns, 400 MHz on ASAP7) and one synchronous active-low
reset.

This page explains how the block works and why it is cut this way. The ports and
registers are specified in ``interface.rst``, the channels between units in
``microarchitecture.rst``, and the fence protocol's model-checked rules in
``protocol_model.rst``.

Block diagram
-------------

::

    core 0..7
      |  request, fence, PMP            ^ response
      v                                 |
   +------------------+  probes   +------------+  probe   +-------------+
   | ist_core_port x8 |---------->| ist_router |--------->| ist_slice   |
   |  ITLB 32, DTLB 48|<----------|  allocator |<---------|  x8         |
   |  miss queue 16   |  results  |  giant 16  |  hits    |  8 ways x   |
   +------------------+           |  crossbar  |<--+      |  256 sets   |
            ^                     +------------+   |      +-------------+
            | marks, L1 fence         ^  fills     |             | misses
            |                         |            |             v
   +------------------+          +--------------------------------------+
   | ist_shoot        |--------->| ist_walker (16 walk contexts,        |
   |  fence sources   |  marks   |  128 requester slots)                |
   |  broadcast queue |          +--------------------------------------+
   |  IOMMU queue     |<-- IOMMU requests, completions
   |  VMID slots      |             |  ^          |  ^          |  ^
   +------------------+             v  |          v  |          v  |
            ^                  ist_walk_cache   ist_pmp      ist_mem ---> AXI4 master
            |                  (S1 32, G 32,    (PMP copy    (16 IDs,
   APB4 --> ist_regs <--> ist_ras  GPA 64)       per core)    reorder)
                          (logs, counters, injection, watchdog, recovery)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 8 36 40

   * - Unit
     - Count
     - Holds
     - Job
   * - ist_core_port
     - 8
     - 32-entry ITLB, 48-entry DTLB, 16-entry miss queue
     - L1 lookup, permission check of every response, miss issue, L1 fill
   * - ist_router
     - 1
     - 16-entry array of 1 GiB and 512 GiB leaves
     - probe allocation to slices, giant-page lookup, response crossbar, fill routing
   * - ist_slice
     - 8
     - 8 ways of 256 sets in single-port RAMs
     - three-stage lookup, fill, scrub, drop, fence, slot sweep
   * - ist_walker
     - 1
     - 16 walk contexts, 128 requester slots
     - merge, walk, A/D updates, fill, answer every requester
   * - ist_walk_cache
     - 1
     - first-stage non-leaf (32), G-stage non-leaf (32), GPA-to-HPA (64)
     - table-address caching for the walks
   * - ist_mem
     - 1
     - AXI ID pool and response table
     - PTE reads and AtomicCompare writes, error responses
   * - ist_pmp
     - 1
     - PMP copy per core, PMA table
     - check of every implicit access
   * - ist_shoot
     - 1
     - fence sources, broadcast command queue, IOMMU command queue, VMID slot table
     - runs every fence through its three phases
   * - ist_ras
     - 1
     - error log, counters, retire lists, injection, watchdogs
     - logging, thresholds, injection, recovery sequencing
   * - ist_regs
     - 1
     - APB4 register file
     - software view of all of the above

Every size is a parameter of ``ist_top``, so the block also elaborates at two ports,
two slices and four entries per structure, which is what the formal proofs use.
Every RAM sits behind the single-port wrapper ``ist_ram_sp``.

Entries
-------

An entry maps one page of the input address to a PPN. The input address is the VA for
a single-stage translation, the guest VA for a two-stage one, and the GPA when only
the G-stage is active. Besides the page number and PPN, an entry carries V, the ASID,
G, its effective page size, the first-stage leaf size, its stage kind (S, VS only,
G only, or VS and G), the modes of its stages, and in the full build the 14-bit VMID.
Slice words also carry a 5-bit VMID slot, which lets a guest fence invalidate a VMID
without a sweep. The slot is never the only record of the VMID, because two guests
that once held the same slot must never share a word. A two-stage entry keeps
the VS-stage permissions apart from the G-stage R, W, X and D, so a fault can report
the right cause. The tag is the whole page number above the page offset, so a match
never depends on where the entry was found.

The effective size of a two-stage entry is the smaller of its two leaves. If a guest
maps a 2 MiB page onto 4 KiB G-stage pages, the entry covers 4 KiB but keeps the VS
leaf size of 2 MiB in ``leaf_size``, and an address fence compares at that size. That
way an HFENCE.VVMA for any address in the 2 MiB page removes every 4 KiB piece.

The slices hold 4 KiB, 64 KiB and 2 MiB pages, the router's giant array holds 1 GiB
and 512 GiB pages, and an L1 holds any size. A 64 KiB Svnapot page is stored in a slice
as the 4 KiB piece that was walked, marked as NAPOT, and the L1 that receives it keeps
the whole 64 KiB. A leaf with A clear is never cached. A leaf with D clear is cached,
and a store that finds it either needs a walk (hardware A/D updating) or takes a store
page fault.

Hart-local and global modes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The privileged specification makes ASIDs and VMIDs local to a hart, and a shared TLB
must look private to each hart. So every entry and every merge key also carries the
number of the core whose request caused the walk, and lookups compare it while the
block is in hart-local mode, which is the reset state. Two cores that both run ASID 0
with different page tables then never see each other's translations. Software that
hands out ASIDs and VMIDs across the whole cluster can switch to global mode, and cores
then share entries. Broadcast invalidation works the same way in both modes. In global
mode a translation walked for one core is served to others, so the cores must agree on
the PMP settings that cover page-table memory.

ist_shoot owns the mode that the arrays see. A local fence in hart-local mode removes
only its own cores' entries (see Merging), so entries that another core walked from
other tables can outlive every fence that software issues. When CTRL.GLOBAL is set in
hart-local mode, the sequencer therefore runs one flush of kind ``FK_ALL`` (every stage,
no address or ASID, no core compare) as its next operation, and only after that flush
completes does ``global_mode`` rise for the ports, router, slices, walkers and walk
caches. Until then they keep comparing the core, which is always safe. The flush works
like any local operation, so a walk in flight is marked no-fill and answers only the
requests it holds, and phase 3 keeps their answers out of the L1s. A walk that starts
after phase 1 reads the tables after the CTRL write, when software already promises one
set of tables per ASID, so its fill may be shared once global mode starts. Clearing GLOBAL
drops ``global_mode`` at once, because hart-local lookups never use another core's
entry. For example, core 1 walks page 0x4000 of ASID 9 from its own tables, then
software sets GLOBAL and core 0 asks for 0x4000 of ASID 9 from the shared tables. The
flush has removed core 1's slice word before core 0 can match it without the core, so
core 0 walks (top-level test ``global_switch``).

Core port
---------

A port accepts one request per cycle and answers each one, in any order, with the
core's tag. The L1s are fully associative with tree pseudo-LRU, and an L1 hit is
answered two cycles after the request is accepted. Every L1 entry carries SEC-DED
check bits that are used for detection only, because the injection campaign puts
double-bit errors into every array and parity would pass them. We check one codeword
per lookup. The first cycle compares the stored tags of every entry, and the second
takes the one matching word and runs its codeword through a single syndrome check. A
codeword error drops the entry, is reported and makes the request a miss. Two matching
entries can only come from a corrupted tag, because fills keep clean entries apart, so
a multiple match is treated the same way and every matching entry is dropped. An entry
is therefore checked whenever it is used, and a corrupted entry that a fence's tag
compare passes over can never answer. Checking every entry every cycle would need
about eighty encoders per port, more logic than the L1 flops themselves.

A fill searches the L1 through a second search port and invalidates every entry that
overlaps the new one. Without that, an L1 could hold a 4 KiB entry and a new 2 MiB
entry that both match one address after software promoted the page. The fill takes two
cycles. The first finds the overlapping entries and picks the slot (a free or
overlapping entry, else the pseudo-LRU victim), and the second clears them and writes
the slot from registers, so the victim search never drives the write enables in the
same cycle. A fill in its first cycle cannot see the one being written, so it compares
itself with that one too, clears its slot if the two overlap and otherwise passes over it.

A miss takes a miss-queue entry and is offered to the router in the next cycle. We
have sixteen entries per port where the requirements name four. By Little's law, five
translations per cycle across eight ports at an eight-cycle miss latency need more
than five misses in flight per port, and four entries would cap the block at
32 / 8 = 4 per cycle. The extra entries also give the allocator a choice of slices.
Probes carry only what a slice compares, and the walker reads the rest of a miss
when its walk starts. The status bits stay with each miss-queue entry. The root
pointers (satp, vsatp and hgatp) are nearly always the same few values, so each port
keeps every distinct set once, in a four-entry context table with a use count per
entry, and each miss-queue entry holds an index into it. This saves about 3,000 flops
per port over a copy per entry. A request that needs translation takes a use when it
is accepted, either of the entry with the same roots or of a free entry, and gives it
back when it is answered from the lookup or when its miss-queue entry is freed. Only a
request with new roots is refused, and only while all four entries are in use. For
example, a core that runs one process keeps sixteen misses open under one entry, and
a core that switches among five processes waits, at the switch to the fifth, until
every open request of one of the other four has been answered.

Every response, from a slice or a walk, is checked at the port against the
requester's access type and privilege, with the same permission function the walker
uses, and then fills the L1. A guest-page fault found on a cached two-stage entry is
not answered from the entry, because the entry holds no GPA. The request goes to the
walker as a forced walk, which reports the GPA. The core has one answer slot per
cycle. A result from the router waits in a two-entry buffer and takes the slot in any
cycle that the lookup path leaves free, and a request that misses or a cycle without a
request leaves it free, so misses stream at one per cycle. When a buffered result has
waited two cycles, or the buffer is full, the port refuses one request, and the slot
that this frees two cycles later goes to the oldest waiting result. Each result
refuses at most one request and is answered within four cycles of reaching the
buffer, so L1 hits never starve a miss response.

Router
------

The router sends each probe to slice ``hash(A[49:21])``, an XOR fold of the 2 MiB
region number, so the 4 KiB and 2 MiB probes for one address meet in one slice. The
allocation runs one request, grant and accept iteration per cycle in the manner of
iSLIP: each port shows which slices it has waiting misses for, each slice grants one
port, and each port accepts one grant, with round-robin pointers. A port that holds
misses for a busy slice still issues to the others, which the throughput target
needs.

On its way each probe is compared with the 16-entry giant array. A matching giant
word travels with the probe and is decoded and confirmed in the slice's S2 and S3
like a ninth way, so every probe has exactly one response path and a fence meets every
entry in one place. A giant hit updates the array's pseudo-LRU in the cycle after its
lookup, from the slice's probe register, so that the probe allocation does not reach
the replacement state in one cycle. A late update can only change which entry the next
giant fill replaces. The response crossbar has nine sources (eight slices and the
walker pool) and gives each port one result per cycle. Fills from the walker pool
also pass through the router, which writes giant leaves itself and sends the rest to
the slice of their page.

Slice
-----

A slice has eight ways of 256 sets, one ``ist_ram_sp`` per way, and each word holds
the valid bit, the entry and SEC-DED check bits over both. The slice is split into
these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ist_slice
     - way RAMs, S1 arbitration, initialization, fills, outcome queues and error report
   * - ist_slice_lookup
     - S2 and S3: correction, tag compare, fill placement, first error, pseudo-LRU bits
   * - ist_slice_fence
     - fence schedule and its share of S1, fence write queue, broadcast count
   * - ist_slice_repair
     - the two scrub and drop slots
   * - ist_slice_sweep
     - VMID slot sweep and its write queue

Two way groups
~~~~~~~~~~~~~~

The ways form two groups of four that are addressed separately. For an address in
2 MiB region R, the 2 MiB entries of R live in group ``g(R)`` (a hash bit of R that is
not one of the slice bits) and its 4 KiB and NAPOT entries live in the other group. A
probe therefore reads the 4 KiB set in one group and the 2 MiB set in the other in the
same cycle, and a translation costs one slice cycle whatever its size. If a probe had
to try the 4 KiB set and then the 2 MiB set, eight slices would manage only four
translations per cycle.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S1
     - arbitrate, form both set indices, read all eight ways
   * - S2
     - decode and correct all eight words and any giant word
   * - S3
     - compare the corrected tags, choose the result, queue any scrub or drop, update
       the pseudo-LRU bits

The pipeline takes a new probe every cycle and never stalls. A slice accepts a probe
only when its outcome queue has room for the result, hit or miss, counting the probes
already in S2 and S3. Writes take the S1 slot from a new probe, in the priority
initialization, fill, scrub and drop, probe. A running fence and the VMID slot sweep
sit outside this order and share S1 with it, as described below and under VMID slots.

A fill passes the pipeline as a read and then a write. The read finds a way that holds
the same page, else an invalid way, else the pseudo-LRU victim (skipping retired
ways), and the write goes into that way. Only one fill is in a slice at a time, from
its read until its write. With two, each could read the set before the other wrote
and the same page could land in two ways.

Fences in a slice
~~~~~~~~~~~~~~~~~

A slice runs a fence in one of three ways. An address fence of the first stage reads
the 4 KiB and 2 MiB sets of its address once and writes the matching ways invalid. A
fence with neither address nor ASID is a blind sweep, which writes every way of every
set invalid without reading, one set per cycle in both groups. Every other fence (an
ASID, a VMID, or a guest address) is a read sweep. It reads each set, compares the
corrected words in S2 and S3 like a probe, and queues a write of the covered ways for
the sets that hold any. Only the covered ways get a write enable, because each way is its own
RAM.

Probes, fills, scrubs and drops keep running while a fence runs. The fence owns seven
S1 cycles in eight, and the eighth is open to the others in their usual order. The
fence takes an open cycle too when nothing else wants it. Under a probe in every cycle
a slice therefore still answers one probe in eight cycles, and a fence takes at most
8/7 of its quiet time. With 256 sets that is:

.. list-table::
   :header-rows: 1

   * - Slice fence
     - RAM operations
     - Quiet
     - Probe every cycle
   * - Address (first stage)
     - 1 read, at most 1 write
     - 7 cycles
     - at most 9 cycles
   * - Blind sweep
     - 256 writes
     - 259 cycles
     - at most 296 cycles
   * - Read sweep (ASID, VMID, guest address)
     - 256 reads, at most 256 writes
     - at most 515 cycles
     - at most 589 cycles

The cycles are counted from the slice's fence start pulse to its done. We keep the
fence's share high because fences run one at a time in ist_shoot and a core waits for
its own, so a longer sweep delays every fence queued behind it. The all-ASID broadcast
must also complete within 400 cycles, and 296 leaves room for phases 1 and 3. The
blind sweep is already at one cycle per set, the least a one-port RAM allows. A read
sweep could overlap the write of one set with the reads of the next only by addressing
each way on its own, and since S2 and S3 handle all eight ways of one read together we
have not done that.

Words change under a running sweep, and these rules keep that safe:

* A fill written after the sweep read its set holds a newer word, so its ways are
  taken out of the sweep's pending write (in S2, S3 and the fence write queue). Fills
  taken after the fence's start come from walks that phase 1 left unmarked, so they
  may pass the sweep.
* A scrub or drop does not change the pending write, because it rewrites the word
  that the sweep judged, or clears it. A scrub or drop still queued when the sweep
  writes its way is cancelled by that write, like any other write after its read.
* A probe that finds an error in a word with a pending fence write leaves it to that
  write, and a fence read does not report a word that a probe has already reported.

A probe that reads a set before the sweep reaches it can answer the old translation.
That is allowed because the fence completes only after phase 3. For a local fence the
issuing core is blocked and its covered misses fill no L1, and for a broadcast every
covered miss in flight drops its answer and probes again.

The slice's other rules against its own hazards are these, and the slice pipeline
model checks them cycle by cycle together with the ones above:

* A fence enters S1 only when no fill is between its read and its write. New fills are
  held from the fence's start until it enters so the wait always ends.
* A scrub or drop is cancelled by any other write to its way after the probe read
  it, even one that lands while the probe is still in S2 or S3.
* A fence also invalidates every word with an uncorrectable error.

After reset a slice writes every word invalid (256 cycles, both groups at once)
before it accepts probes.

Walker pool and walk caches
---------------------------

The pool has sixteen walk contexts that share one step pipeline (walk-cache lookup,
PMP check, memory issue, PTE check). Its requester table has one slot for each
miss-queue entry of every port, 128 slots, so a miss can always be taken and the
table never overflows. A slot is waiting for a walker, merged into a walk, or parked
until a walk ends. A new miss merges into a walk of the same page, V, ASID, VMID,
stage kind and modes (and core, in hart-local mode) until that walk has read its
leaf, and is parked after that. When the walk ends it answers its merged requesters
one per cycle and tells each parked one to probe again (``RES_RETRY``), which then
finds the new slice entry unless a local fence marked the walk no-fill. In the full
build a merged or parked requester that needs no bit of a failed A/D update of a
two-stage or G-only walk is not answered from it: it waits for a walker again and
walks alone, neither merging nor parking.

The answer is chosen a cycle before it is taken. A round robin over the sixteen slots
of each port and one over the ports pick a slot that can be answered, and in the next
cycle the table checks that slot and its walk again before it takes the answer. We
split it this way because a single round robin over all 128 slots, fed by the walk
status, did not fit in 2.5 ns. A fence, a watchdog expiry or the end of a walk can land
between the two cycles, so a pick that no longer qualifies is dropped, which costs one
answer cycle. For example, a requester merged into a walk that a broadcast marks in
that cycle is not answered, and it waits for a new walk. The pick stage adds
one cycle to every walker answer.

A walk follows the privileged specification's translation process for Sv39, Sv48,
Sv39x4 and Sv48x4, up to 24 reads for Sv48 over Sv48x4. The requester table picks the
stage kind from V, vsatp and hgatp when the walk starts (S, VS only, G only, or VS and
G), and the kind and both modes are part of the merge key. A first-stage walk starts
with one lookup of the first-stage non-leaf cache, which keeps the next table address
as the PTE gives it (a GPA in a nested walk), so G-stage fences never need to touch it.

In a nested walk every VS table address is a GPA. Before each VS read the walk looks
the GPA up in the GPA-to-HPA cache and the G-stage non-leaf cache at once. A hit in the
first gives the host page directly. Otherwise the walk reads the G-stage tables from
the deepest table the second cache holds, or from the hgatp root, filling both caches
on the way. The G-stage leaf of a table page must allow a user-mode load, which needs R
because MXR does not apply to implicit accesses. The final GPA of the VS leaf goes
through the same step, and a G-only walk is that step alone, applied to the guest VA.
All G-stage reads use the same PMP, memory and PTE-check stages as first-stage reads,
so native and nested walks share the pipeline.

The G-stage non-leaf cache (32 entries) keeps G-stage table addresses by GPA, and the
GPA-to-HPA cache (64 entries) keeps G-stage leaves with U and A set, with their size,
NAPOT bit, G-stage permissions and PBMT. Both are tagged by VMID, G-stage mode and
core (compared in hart-local mode only), and neither exists in the native build. All
three caches are fully associative flop arrays with SEC-DED per entry, one lookup per
cycle each and tree pseudo-LRU replacement. Lookups and fences compare the stored
bits, and a stored match is confirmed against the corrected word in the next stage,
where a mismatch or an uncorrectable error drops the entry and the lookup misses. A
corrected word is used and scrubbed. The giant array follows the same rule.

A stored-bit compare can miss an entry whose key bits have flipped, so every fence also
sweeps each cache, eight entries per cycle, and drops every word whose check bits show
an error. The sweep takes four cycles for 32 entries and eight for 64, plus one cycle
per word that it drops. HFENCE.GVMA drops every G-stage table of its VMID and, in the
GPA-to-HPA cache, the leaves of its VMID that hold its GPA. First-stage fences leave
the G-stage caches alone apart from the sweep. While a fence runs, a G-stage lookup
that finds a correctable error drops the word and misses, because the flipped bit could
be the one that hid the entry from the fence.

At the leaf the walk checks the PTE (reserved bits, misaligned superpage, NAPOT
encoding, PBMT) and then the leaf again for every merged requester, because merged
loads, stores and fetches can have different outcomes. A two-stage entry has the
smaller of the two leaf sizes, keeps the VS leaf size for address fences, and takes
the VS-stage PBMT when it is not zero and the G-stage PBMT otherwise. Each requester
is checked against the VS leaf before the G leaf, so a VS permission failure is a
page fault even when the final GPA has no G-stage mapping.

A fault in the G stage is a guest-page fault of the original access type. The answer
carries the GPA (the exact PTE address for an implicit VS table access, which also
sets ``implicit_access``, or the final GPA with the requester's own page offset). A
G-only request whose VA does not fit the G-stage mode faults without a walk and
reports a GPA of zero, which the privileged specification allows.

In the full build the walker updates A and D in memory wherever menvcfg.ADUE (S and G
stages) or henvcfg.ADUE (VS stage) of the request that started the walk is set, and
otherwise behaves as Svade: a clear A, or a clear D under a store, faults and nothing
is written. Each PTE that needs A or D gets its own AtomicCompare at the point where
the need is known, in walk order, and a walk has one outstanding at a time. In a
nested walk the G-stage leaf of each VS table page gets A when it is first read. When
the VS leaf needs an update, we translate the GPA of the VS leaf PTE again as an
implicit store, so the G-stage leaf of that table page is checked for W and gets D,
and then read the VS leaf again. Then the VS leaf gets A and, for a store, D, and last
the G-stage leaf of the final GPA gets A and D. A nested Sv39 walk can issue six of
them and an Sv48 walk seven. Before each one ist_pmp checks the PTE address as a
write, which also refuses a PMA region without atomics. A compare that fails restarts
the walk from the root.

A walk sets A speculatively on any leaf it reaches, but D only for its own access,
which is that of the request that started it. A merged store that needs D the walk did
not set is walked again on its own, so D is never set for a store that did not pass
its checks. When an update fails, only the requesters that needed it take the walk's
fault. A merged requester that needed no bit of it is answered from the leaf of a
single-stage walk, and is walked again after a nested or G-only walk. A store that
finds D clear in a cached entry is treated as a miss and walks. The interface
specification gives the exact rules.

Memory and PMP
--------------

ist_mem gives each AXI transaction a free ID from sixteen and maps the response back
to its walk, so responses can return in any order. Reads and AtomicCompares share the
IDs, and an ID is never reused while either response of its transaction is
outstanding. PTE reads are single 8-byte beats, and an A/D update is an AXI5
AtomicCompare of the 8-byte PTE, sent as the compare value and the swap value in two
beats. It is complete when both its R and B responses have arrived, in either order,
and the walker gets one answer with the old PTE value. An R beat that comes before its
B waits in one of four data slots, which also bounds the atomics in flight. SLVERR or
DECERR on either channel becomes an access fault of the original access, and an
AtomicCompare that fails this way updates and fills nothing. The native build never
issues an AW or W beat. Because a walk's busy flag covers every ID that it holds, the
watchdog's recovery keeps the walk context out of use until the last response of each
of its transactions, atomics included, has returned. ist_pmp checks every implicit access
against the PMP entries of the core whose request started the walk, and against the
PMA table, in two pipeline stages.

Fences
------

ist_shoot takes the cores' fences (SFENCE.VMA, HFENCE.VVMA, HFENCE.GVMA, the Svinval
forms and SFENCE.INVAL.IR), the broadcast commands that software queues over APB and
the commands of the system IOMMU, and runs them one operation at a time through three
phases. An operation is one broadcast command or one local fence, and it may carry the
queued fences of other cores that it covers (see Merging below). Each phase starts every target at once and
waits for all of their done pulses.

1. **Walks.** The pool marks every walk that the fence could cover, and the walk
   caches invalidate what the fence covers in the same cycle. A local fence marks a
   walk no-fill. The walk goes on and answers the requesters it already holds, which
   were all accepted before the fence, but it fills nothing (no slice, giant-array or
   walk-cache fill) and takes no new merges, so a later miss for the same page starts
   its own walk. A broadcast marks the walks it covers. A marked walk neither fills
   nor answers, and once its outstanding reads have returned it gives up its walk
   context. Its requesters go back to the end of the waiting list and walk again from
   the root when their turn comes. We free the context rather than restart the walk in
   place because a stream of commands that cover sixteen walks would otherwise hold
   every context, and a request that none of them covers would never get a walker.
   A broadcast whose address covers the walk only if the walk ends on a large page,
   and an ASID broadcast that covers it only if its leaf is not global, wait for the
   leaf before they mark, so a command for another page or ASID never costs the walk
   anything. A FORM 2 command with an address names a guest physical page, and it
   covers a nested walk only when the walk has used a G-stage translation that contains
   that page, for a VS table page or for its final GPA. A page-by-page unmap of guest
   memory therefore leaves the guest's other misses alone.
   Every covering broadcast marks again, and no fence ever waits for a walk. A walk
   that a broadcast passes over takes the pool's new broadcast count, as a new walk
   does, because it has read nothing that the broadcast covers. Its answer is then
   never dropped as older than that broadcast, however many broadcasts the walk
   outlives. From the start until its done the
   pool presents no new fill, and its done waits until every fill it presented
   earlier has been written into its slice or the giant array.
2. **Shared arrays.** The giant array invalidates by compare. A slice first lets any
   fill in its pipeline finish, then reads the 4 KiB and 2 MiB sets of an address
   fence once and writes the matches. A fence with neither address nor ASID writes
   every word invalid without reading (256 cycles), and a fence with an ASID and no
   address reads and writes every set (at most 512 cycles). Probes and fills go on
   during these sweeps (see Fences in a slice). In the full build every guest fence
   retires slots instead, its own VMID's slot or, without a VMID, every live slot,
   and the slices acknowledge in the next cycle (see VMID slots).
3. **Ports.** The covered L1s invalidate, which is the L1 of every core whose fence
   the operation carries for a local fence and every L1 for a broadcast. Each target port marks its covered miss-queue
   entries that have a probe out. After a local fence a marked entry still answers
   its core, because the request was accepted before the fence and may use the old
   translation, but its result does not fill the L1. After a broadcast a marked entry
   drops its next result, whenever it comes, and probes again, because software takes
   the completion as a promise that no core uses the old translation. It does so only
   when the result answers for a page that the broadcast covers. A stream of
   local fences therefore never reissues anything.

Then the operation completes. Every local fence it carries is acknowledged to its own
core, and a broadcast command advances the completed sequence number and raises its
interrupt if asked.

The order is what makes this work. The walks go first, so no fill that was read
before the fence can land in a slice after the slice has been cleaned. The slices go
before the ports, so a probe that a port reissues can never find a stale slice entry.
The ports go last, so a result that was already on its way when the slices were
cleaned is thrown away rather than put into an L1. For example, suppose a walk has
just read the old leaf when a broadcast arrives. Phase 1 marks it and its requesters
walk again, and if it had already presented its fill, phase 1 waits until that fill is
written.
Phase 2 then removes the fill from the slice, and phase 3 drops the old answer if it
had already gone out. Over-invalidation is always allowed. Every fence also
invalidates walk-cache and giant-array entries whose check bits show an error, because
a single-bit error in a compared field could otherwise hide an entry from the fence and
the next lookup would correct and use it. The L1s need no such sweep, because they check
the selected word on every lookup and drop it on any error, so a corrupted entry that a
fence passes over can never answer.

An Svinval operation is acknowledged when it is queued, and SFENCE.INVAL.IR completes
when all of that core's earlier operations have.

Merging
~~~~~~~

An operating system that changes a leaf usually makes every core that uses it fence
the same page, so several cores often queue the same fence at once. Run one after the
other, four blind writes cost 1,024 cycles, and the blocking fences keep their cores'
request ports closed for all of that time. The sequencer therefore merges them. When
it starts an operation, it compares the operation with the queue head of every other
core, and each head that the operation covers joins it and leaves its queue in the
same cycle. A head is covered when all of these hold:

* it is of the same kind (VMA, VVMA or GVMA),
* the operation has no address, or both have an address in the same 4 KiB page,
* the operation has no ASID, or both have the same ASID,
* the operation has no VMID, or both have the same VMID.

For example, SFENCE.VMA with no operands on core 0 takes SINVAL.VMA of any page on
core 2 and SFENCE.VMA with an ASID on core 5, but SFENCE.VMA of page 0x5000 on core 0
does not take SFENCE.VMA with no operands on core 1. Two addresses in one 2 MiB page
do not merge either, because each may be a separate 4 KiB entry. The chosen fence
stays the one of the round-robin pick, so merging does not change which core is
served next.

Phases 1 and 2 run once with the chosen operation. Phase 3 runs on every port, and
each port whose core has a fence in the operation sees it as its own local fence
(``o_port_fence_op[c].core`` is set to the port's number). When the operation
completes, each member fence finishes as it would alone. A blocking fence pulses done
and opens its core's request port, and an SFENCE.INVAL.IR waiting behind a member
SINVAL finishes once the rest of its queue has run.

The operation carries the set of its member cores in ``cores``. In hart-local mode a
local operation also sets ``by_core``, and every covers test of phases 1 and 2 (walk
marks, walk-cache and giant-array compares, slice address fences and ASID sweeps)
then needs the entry's core to be in ``cores``. A core only ever uses entries that
carry its own number in hart-local mode, so this removes everything the member fences
must remove and nothing of the other cores. Without it, one core's fence marked every
core's walks no-fill and cleared their slice words, and under random traffic most
requests walked. A blind sweep (no address, no ASID) still writes every word invalid
for every core, because a read-and-write sweep would cost twice the sequencer time of
the blind write. Broadcasts, the mode flush and every local operation in global mode
leave ``by_core`` clear and match entries of every core. The ports ignore ``by_core``,
because an L1 and a miss queue hold only their own core's live entries.

In the native build the H forms never reach the sequencer. There are no V = 1
translations to remove, and each of them would otherwise cost a slice sweep.

Only queue heads join, so the fences of one core still run in the order they were
accepted. A fence joins only in the cycle its operation starts. A fence that arrives
later waits for the next operation, because phase 1 has already marked the walks and
phase 3 may already have passed its port. A broadcast command takes covered local
fences the same way. Its walk restarts and miss reissues are stronger than what a
local fence needs, and it adds no restart that the command would not make anyway.
The pairwise compares of the eight heads are made every cycle, so the grant of the
round-robin arbiter only selects a row of ready results.
 For a NAPOT page the Svnapot
extension requires software to fence every 4 KiB region of the range (or fence with
rs1 = x0) when it changes the mapping, and until it has, either translation may be
used. The block relies on that, so an L1 may rebuild a fenced NAPOT page from a piece
in another set.

Invalidations from the system IOMMU
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The SoC's IOMMU relays invalidations to every agent that caches translations, for
example when a device and a process share page tables. It reaches the block through a
request channel and a completion channel of its own, so an invalidation of CPU
translations needs no software on a core. A request carries the operands of an APB
broadcast command and an 8-bit ID. ist_shoot keeps the requests in a queue of their
own (``IOMMU_QUEUE``, four entries) and runs each one exactly as the APB command with
the same operands. It is a broadcast in every respect: it restarts covered walks, counts
in the broadcast counts that the walker, slices, giant array and ports keep, retires
VMID slots, and takes the queued local fences that it covers. A command of one source
never merges with a command of the other, because each has its own completion.

Completions leave in acceptance order, at most one per cycle, and have no backpressure.
The IOMMU can bound its own outstanding requests by the queue size, so we need no
completion buffer. A request with the reserved FORM 3 takes a queue entry like any
other and completes with ``IOMMU_BAD_FORM`` when it reaches the head, without running.
Giving it an entry keeps the order rule simple, because a fast error could otherwise
overtake a slow sweep that was accepted before it.

The IOMMU can be reset alone, so the channel has a synchronous reset input of its own.
While it is low, request ready is low, and every request held at that moment is marked
silent: it runs to the end, but its completion is dropped. The marked requests are
always the oldest ones in the queue, because nothing is accepted during the reset, so a
count of silent entries is all we keep. Without this an old completion could answer a
new request that reused its ID. For example, the IOMMU sends ID 2 for page A behind a
long sweep, resets, and sends ID 2 for page B. The completion of A is dropped, and the
only completion with ID 2 that follows is the one for B.

The sequencer now has three kinds of waiting work: local fences, APB commands and IOMMU
commands. When it is free it takes the next kind that waits in the order local, APB,
IOMMU, counting from the kind it ran last. Each kind therefore waits for at most one
operation of each other kind besides the one running, and the start bounds of the
interface specification follow. The APB and IOMMU latency targets are each measured
with the other source idle, because a command that waits behind a sweep of the other
source cannot meet 60 cycles.

VMID slots
~~~~~~~~~~

A fence limited to one VMID would otherwise be a read-and-write sweep of every set,
far beyond the 60-cycle target. This includes HFENCE.GVMA with a GPA, because
two-stage entries are not tagged by GPA, and HFENCE.VVMA with an address, because a VS
superpage over smaller G-stage pages is kept as pieces in the sets of other addresses.
Instead, slice words of the full build carry a 5-bit VMID slot beside the VMID.

``ist_shoot_slots`` keeps 32 slots, each free, live (mapping one VMID) or retired, and
drives the live mappings to every port and slice. All of them read the same flops, so
a retirement reaches every copy in the same cycle. A port looks up the VMID of each
guest request as it looks in its L1, and the miss carries that slot in its probe. A
miss whose VMID has no live slot waits in the miss queue, and the port asks the table
for a slot. The table maps a free one, or, when none is free, retires the least
recently used live slot that no core is running, and the port keeps waiting until the
slot has been swept and freed. A core runs the VMID of its latest request, and a slot
with misses in flight counts as recently used but can still be retired.

The miss queue keeps whether each entry's slot is live in a flop, taken from the view of
the cycle before, so that the view does not reach the router through the probe
selection in one cycle. A probe may therefore carry a slot that was retired one cycle
earlier. It cannot carry a freed or remapped slot, because a slot is freed only after
a sweep of every slice. The slice finds such a slot dead and the probe misses, and the
port holds the slot until the result is consumed, as for any other probe.

A fence of one VMID (HFENCE.VVMA or HFENCE.GVMA with a VMID, local or broadcast, with
or without an address or ASID) retires that VMID's slot on its phase-2 start, and the
slices acknowledge in the next cycle. From then on no probe or fill can use the slot.
A slice answers a guest probe only while the probe's slot is live and still maps the
probe's VMID, and it compares the whole VMID of the word as well. So a word of a
retired slot is dead the moment the slot is retired, long before the sweep reaches
it. The next miss of that VMID asks for a new slot.

Each slice then sweeps in the background, in passes that read every set and invalidate
the guest words of the slots that were retired when the pass started. The sweep takes
one S1 cycle in four, and any cycle left idle, so probes keep three quarters of the
slice while it runs. A retired slot is freed once every slice has finished a pass that
started after the retirement, and no port holds an issued probe that carries it. We
can stop there for these reasons:

* Probes carry a slot only between the port and the slice, and a probe's result is
  consumed before its miss-queue entry is freed or issues again. While a port holds
  such an entry, it reports the slot to the table.
* Walks and parked requests never hold a slot. The walker builds its key from the
  request's context, and it fills and answers with the VMID only.
* A fill takes the live slot of its VMID when the slice accepts it, and its word is
  valid only if that slot is still live and maps the VMID in the cycle of the write.
  Otherwise the fill writes an invalid word into the way it was given. A valid word
  with a slot is therefore only ever written while the slot is live, and a pass that
  starts after the retirement finds every word that the slot was written with.
* A scrub or drop writes back a word that an earlier read found, and its scrub slot
  looks at no slot state. It still cannot bring a word of a retired slot back after the
  pass has judged it. The pass invalidates a word only after reading it, and a queued
  scrub is cancelled by any later write to its way, so the scrub lands before that
  invalidation or not at all. A read that meets the invalidation in its S2 or S3 queues
  no scrub in the first place.

Take the late fill of the design review. A nested walk of VMID A waits on a held read
while a broadcast HFENCE.GVMA of A retires A's slot 3, and a burst of new VMIDs then
wants slots. Slot 3 stays retired as long as A's miss is in flight, because A's port
holds it. When the walk fills at last, A has no live slot, or a new one. The word is
dropped, or written under A's new slot with A's VMID, which is a clean copy because
phase 1 of the fence marked every walk of A that read old memory. It can never land
under another VMID, and the VMID compare in the slice word would stop it if it did.

A local fence in hart-local mode that retires a slot also drops the slice entries of
other cores that run the same VMID. That is allowed over-invalidation, and it costs no
more than the sweep it replaces.

Guest fences without a VMID
^^^^^^^^^^^^^^^^^^^^^^^^^^^

An HFENCE.VVMA or HFENCE.GVMA without a VMID (FORM 1 or 2 without VMID, or a local
HFENCE.GVMA with rs2 = x0) covers guest translations of every VMID. A read sweep of
every set would take up to 589 cycles, against 60 for one address and 400 for every
ASID, so such a fence retires every live slot on its phase-2 start instead, and the
slices acknowledge in the next cycle as for a fence of one VMID. Host words carry no
slot and stay. The fence drops every guest word in the slices whatever its address and
ASID, which is allowed over-invalidation.

The cost moves to the guests. Every guest miss after the fence needs a new slot, and
with all 32 slots live none is free until the sweep has run. A pass takes every slot
that is pending when it starts, so the 32 retirements cost one pass per slice and not
32. All slots that no miss still carries are freed in the same cycle, and the table
maps them again at one per cycle. A slot retired while a pass runs waits for the next
one, so a guest waits at most two passes. We measured the wait in the slot testbench
(two slices of 256 sets, all 32 slots live, each holding guest words in both slices):

.. list-table::
   :header-rows: 1

   * - Case
     - First guest mapped again
   * - Idle slices
     - 270 cycles after the fence
   * - A probe offered to each slice in every cycle
     - 1,147 cycles after the fence
   * - A pass for one VMID already half done, idle slices
     - 423 cycles after the fence

For example, a hypervisor that sends FORM 2 without VMID after it changed the G-stage
tables of several guests completes within the address target, and each guest then
walks its next misses after a pause of a few hundred cycles. Slots that were free
before the fence are mapped at once, so a cluster that runs fewer than 32 VMIDs waits
only for the free ones to run out.

Errors and recovery
-------------------

Every entry is a clean copy of memory, so recovery is always a drop and a re-walk.

* A corrected error is used at once and the word is scrubbed.
* An uncorrectable error drops the word, and the probe is a miss unless another way
  hits cleanly.
* An L1 error drops the entry and the request misses.
* SLVERR, DECERR, a PMP or PMA denial, or a watchdog expiry becomes an access fault of
  the request's access type.

Every array reports each detection to ist_ras with its array, instance, index and way.
ist_ras keeps a first-error record with an overflow flag, a correctable-error counter
per array with a threshold interrupt, and per-array injection that flips one or two
chosen bits of the next word written. A word counts once until its scrub lands. The
threshold only raises an interrupt. A word whose correctable error comes back after its
scrub has a stuck bit, so the recovery sequencer puts it on a short per-array retire
list that fills skip and lookups ignore. Flushing the array instead would cost
thousands of walks and repeat, because the bit stays stuck. On a watchdog expiry the
sequencer ends the walk, answers its requesters with access faults, and keeps the walk
context out of use until ist_mem reports that its AXI transactions have ended.

Builds and reset
----------------

The full build has two-stage translation, VMIDs and VMID slots, and Svadu. The native
build has one stage, no VMIDs, Svade only, no G-stage or GPA-to-HPA cache, and no AXI
writes. Both use the same RTL and top-level ports, chosen by the configuration package
in ``rtl/ist_full.f`` or ``rtl/ist_native.f``.

A reset abandons every accepted request and fence. Each port shows its core that it is
in reset or initializing, and the core reissues what it still needs. The AXI partner is
reset with the block. After reset each port asks its core to resend its PMP entries and
stays not ready until the core has done so and the slices have initialized.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Figure
     - Budget
     - How it is met
   * - L1 hit
     - 2 cycles, one per cycle per port
     - CAM lookup, then check and answer
   * - L1 miss that hits in its slice, no contention
     - at most 9 cycles (8 planned)
     - L1 lookup 2, router 1, slice 3, response crossbar 1, port answer 1
   * - Eight ports missing every cycle
     - at least 5 translations per cycle
     - 8 slices at one probe per cycle, both page sizes in one slice cycle, iSLIP
       allocation, 128 misses in flight
   * - Address broadcast invalidation, 16 walks in flight
     - at most 60 cycles (about 30 planned)
     - marks and slot retirement take a cycle, phase 2 is one read and one write, and
       no fence waits for a walk to answer
   * - Invalidation of every ASID
     - at most 400 cycles
     - blind write of every slice word, 259 cycles quiet and at most 296 with a probe
       every cycle, or a slot retirement for one VMID
   * - Walk, Sv48 over Sv48x4, 40-cycle memory
     - about 1,400 cycles
     - 24 reads and up to 7 AtomicCompares with no walk-cache hits, plus 5 reads when the VS leaf is updated
   * - Answer bound without memory stalls
     - two walks plus the wait for a walker, plus one wait and one walk per covering
       broadcast, and the rest of a walk and one wait per local fence that marks the walk
       a request is parked behind
     - local fences never restart a walk or reissue a miss, a broadcast costs a
       request at most one walk, and broadcasts that do not cover a walk leave its
       count and its walker alone
   * - Recovery from an injected error
     - at most one walk
     - every error is a drop and a re-walk, and stuck words are retired
   * - Clock
     - 2.5 ns at the slow ASAP7 corner
     - SEC-DED decode and compare in separate stages, PMP check in two stages
