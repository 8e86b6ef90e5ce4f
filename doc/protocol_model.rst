Protocol models
===============

Three Murphi models check the fence protocol. The first, ``model/ist_fence.m``, follows
the messages among ist_shoot, the walker pool, the walk cache, the router, a slice and
the core ports, one atomic action per rule. The second, ``model/ist_slice_pipe.m``,
follows the slice lookup pipeline one clock cycle per rule, with the RAM words, the S2
and S3 registers, the fill, fence and scrub state and the outcome queue. The third,
``model/ist_slots.m``, follows the VMID slots of the full build among the slot table,
the ports, the walks and the slices, again one message per rule. All three are
checked with rumur. ``make model`` runs ``model/run.sh``, which generates each
verifier, compiles it with ``cc -O2 -mcx16`` and runs it. The script fails when a tool
is missing, when a clean run reports anything, when a run passes its five-minute limit,
or when a run that removes one rule of the design no longer finds the fault that the
rule prevents.

Each design rule is a constant at the top of its model (``FIX_...``), set to 1. A
second set of runs clears one of them at a time. Those runs are how we know that every
rule below is needed and that the properties can fail.

The rules that the models fixed
-------------------------------

These are the rules the RTL must follow. Local fences (SFENCE.VMA, HFENCE.VVMA and
HFENCE.GVMA from a core) and broadcasts differ only in phases 1 and 3. A local fence
never restarts a walk or reissues a probe, and only a broadcast does.

#. A local fence marks each covered walk no-fill. The walk still answers the
   requesters that it holds, which were all accepted before the fence, but it sends no
   fill to a slice or the giant array and writes nothing into the walk cache.
#. A no-fill walk takes no new merges. A miss that would have merged waits for a walk
   of its own, even when it comes from a request accepted before the fence.
#. A broadcast marks each covered walk to restart. The walk writes nothing and answers
   no requester, and it restarts from the root once its outstanding reads have
   returned, or at once when none is outstanding. A restart clears a no-fill mark left
   by an earlier local fence, because every read after the restart samples memory
   written before both fences.
#. Every covering broadcast marks again, even a walk that an earlier broadcast has
   restarted, and no fence waits for a walk to answer.
#. The walk cache invalidates in the cycle of ``o_walk_fence_start``, the same cycle
   in which the walks are marked. A walk whose walk-cache lookup is in flight in that
   cycle counts as a walk in flight and is marked. The model makes the lookup and the
   mark atomic, so it relies on this rule rather than checking it.
#. From the start pulse of phase 1 until its done, the pool presents no new fill. A
   fill that was already valid on ``o_fill_valid`` at the start must still be
   delivered, because valid cannot drop before the transfer. The pool's done waits
   until that fill has been taken and ``i_fill_idle`` is high, which means the router
   queue, the slice fill queue and the slice pipeline hold no unwritten fill.
#. A new miss merges into an unmarked walk until the walk has read its leaf and is
   parked after that. When a walk restarts, it becomes open to merges again and its
   parked requesters stay parked. When a walk ends it answers its merged requesters,
   then sends ``RES_RETRY`` to each parked requester.
#. In phase 3 of a local fence the issuing port marks each miss-queue entry that has a
   probe out not to fill the L1. Its response still answers the core. In phase 3 of a
   broadcast every port marks each entry that has a probe out with the broadcast's
   number. The entry drops a result that was read before that broadcast (rule 18) and
   issues its probe again, and it answers the core with any other result. A reissue
   clears both marks, because the new probe meets the slices after both fences. An
   entry that is still waiting to issue needs no mark, because its probe meets the
   slices after phase 2 and cannot merge into a marked walk.
#. A slice holds new fills from its fence start pulse until the fence's entry into
   S1, so that the drain of fills always ends. From the entry on, probes, fills, scrubs
   and drops share S1 with the fence and run between its read of a set and its write.
#. A fence enters S1 only when no fill is between its read and its write. One fill is
   in a slice at a time, from its S1 read until its word has been written, and
   ``o_fill_busy`` covers exactly that time plus the wait in the fill input buffer.
#. A scrub or drop is cancelled by any write to its way after the probe's S1 read,
   including a write that lands while the probe is still in S2 or S3, and including
   the fence's own write.
#. A fence invalidates every slice word with an uncorrectable error as well as the
   covered words, because an uncorrectable word cannot be compared. In the flop arrays
   (walk cache and giant array) a fence also invalidates every entry whose check bits
   show an error, because the fence compares stored bits.
#. A slice accepts a probe only while the probes in S2 and S3 plus the outcomes in its
   queue are fewer than the queue depth, counted from registers at the start of the
   cycle.
#. A fill written to a way after the fence read its set takes that way out of the
   fence's pending write, so the fence never erases a newer word.
#. Only fills do that. A scrub or drop between the fence's read and write leaves the
   pending write alone, because it rewrites the word that the fence judged, or clears
   it.
#. A queued local fence joins another core's fence or a broadcast only in the cycle
   that operation starts. A fence that arrives later waits for the next operation.
#. Phase 3 of an operation that carries the local fences of several cores treats the
   port of every one of those cores as the issuing port.
#. The walker pool counts a broadcast at its phase 1 start, the slice and the giant
   array when their phase 2 is done, and a port at its phase 3. A walk takes the pool's
   count at its start and at every restart, and every answer of the walk carries it. A
   slice or giant hit carries the array's count at its read, and a retry the pool's
   count. A result is older than a mark when its count is below the mark's number, and
   that compare must stay exact however many broadcasts the result has outlived.
#. A walk that phase 1 of a broadcast finds not covered, and that is not a suspect
   waiting for its leaf, takes the new count as a restarted walk does. Broadcasts that
   do not cover a walk then never age its answer, and a live walk's count is never
   more than one broadcast behind the pool's.
#. An IOMMU command is a broadcast in every phase. It restarts the walks that it
   covers, is counted by the pool, the slice, the giant array and the ports, marks the
   covered miss-queue entries with its number and takes the queued local fences that it
   covers. Its completion is given only after its last port done, and the promise of
   the completion is the one that an APB command gives at its own.
#. When the sequencer is free it starts the first waiting kind of work in the order
   local, APB, IOMMU that follows the kind it started last. The head of the IOMMU queue
   therefore waits for at most one local operation and one APB command besides the
   operation that is running.

A probe that reads a set before the fence writes it may answer the old translation.
The models check that this never outlives the fence: the port phase runs after the
slices, so the issuing core of a local fence fills no L1 from a covered miss, and a
broadcast drops and reissues every covered miss in flight whose result was read before
it (rules 8 and 18).

Dropping every covered result, which was the earlier form of rule 8, also drops the
answer of a walk that the same broadcast restarted. That answer is new, and when it is
a page fault or its fill has not reached the slice, the reissued probe walks once more.
The broadcast then costs the request two walks, and a stream of covering broadcasts
can keep it from ever being answered. Rule 18 keeps that answer, so each covering
broadcast costs a request at most one walk.

Rule 19 closes the same hole for broadcasts that do not cover the walk. Take a load to
a page with no valid leaf whose miss a covering broadcast marks and whose walk it
restarts. Broadcasts of other pages then follow back to back. Without rule 19 each of
them ages the walk's count, the walk outlives ``SEEN_WALK_LIMIT`` and answers
``too_old``, the port's mark drops that answer, and the page fault fills nothing, so
the reissued probe walks again for as long as the stream lasts. With rule 19 the
walk's count follows the pool's, and the answer is kept.

What we had to decide
~~~~~~~~~~~~~~~~~~~~~

The architecture leaves a few points open, and the model settles them as follows.

* A broadcast promises that no core uses the old translation after completion. We
  read that as covering requests still in flight at completion too, so the model checks
  a response against the newest broadcast that completed before it was consumed, not
  only against the fences before the request. A local fence makes no promise for
  requests accepted before it.
* A walk marked by both kinds of fence restarts, and the restart clears the no-fill
  mark (rule 3). A miss-queue entry marked by both drops and reissues, and the reissue
  clears the no-L1 mark (rule 8). A retry from a parked slot keeps the no-L1 mark.
* A merge into a no-fill walk is refused even for a request accepted before the fence,
  because the port cannot tell the walker when a request was accepted and the entry
  waiting to issue is not marked (see ``fence_no_nofill_merge`` below).
* The restart of a broadcast-marked walk is not needed for the properties. A version
  of the model in which a broadcast marks walks no-fill like a local fence, and they
  answer but take no merges, passes every property at the ``fence_base`` size
  (1,605,745 states), because phase 3 drops every answer that such a walk gives a
  port. That run predates rule 18 and has not been repeated with it. We keep the
  restart because the restarted walk fills the slice, so the reissued probe usually
  hits instead of starting a second walk.

* The pool counts a broadcast at its start pulse rather than at its done. A walk that
  the broadcast restarts in phase 1, before the pool's done, then carries the new
  count, and its answer is kept.
* A slice hit read in phase 1 or 2 of a broadcast carries the count from before it,
  even when it reads a word that the restarted walk has just filled, and it is dropped
  if phase 3 then marks its entry. That costs the request a probe and at most one walk,
  which the bound allows.
* A retry that is not dropped clears the entry's broadcast mark as a dropped result
  does, because the probe goes out again after the mark.
* The RTL counts modulo a fixed width, flags a walk that has outlived
  ``SEEN_WALK_LIMIT`` broadcasts as ``too_old`` (older than any mark), and stops
  comparing a mark after ``SEEN_MARK_LIMIT`` broadcasts. The model keeps a walk's count
  exact for two broadcasts and then makes it too old, which stands for
  ``SEEN_WALK_LIMIT`` at a size the model can reach. It compares marks and results
  exactly and never stops comparing a mark. A result in the model can wait in the
  crossbar through any number of fences, so the model cannot check the mark limit and
  relies on the microarchitecture for it. The run ``fence_count_wraps`` shows what
  happens with a bare wrapping count.
* A walk marked by a covering broadcast is not refreshed by a later broadcast that
  does not cover it, because the restart will give it a new count anyway. The model
  has no suspects, so rule 19's exception for them is not checked (see Left out).
* The interface specification promises the new translation from PTE reads made after
  an IOMMU command's acceptance. The model takes the memory version at the command's
  start as its floor, as it does for a queued local fence. That version is at least
  as new, so the check is at least as strict.

The fence model
---------------

The model holds one page. Its translation is read through a non-leaf PTE that points
at a leaf table, and software changes it in one of two ways: it writes a new leaf
table and moves the non-leaf PTE to it, or it rewrites the leaf in place. Each write
makes a new version of the translation, and old tables keep their old leaf, as they
would until software frees them. A walk reads the non-leaf PTE (or hits the walk cache)
and then the leaf. A memory read samples memory when it is issued and returns later,
so a read can carry a value from before a change into the time after a fence has
started.

A fence can be local to either core or a broadcast, and it is issued whenever no
other fence runs, so a broadcast can follow a local fence while the walks and
miss-queue entries that the local fence marked are still in flight, and the other way
round. The fence's floor is the memory version when it is issued, since software
changes the page before it fences. With ``OTHER`` set, a broadcast can also be for
another page. It covers nothing in the model and only moves the counts: phase 1 finds
the walk not covered, the slice and giant array acknowledge without writing, phase 3
marks nothing, and queued local fences wait for the next operation. With ``NOLEAF``
set the page has no valid leaf, so a walk answers a page fault that fills no slice and
no L1, and every reissued probe walks again, as in design review row L1. With ``QUEUE`` set, a local fence can also arrive
while another operation runs. It then blocks its core and waits in the queue, and
every queued fence joins the next operation that starts, because in the model every
fence covers the one page. A joined fence takes the floor of that start, which is at
least its own.

With ``IOMMU`` set, the IOMMU command queue holds up to that many commands, each a
broadcast of the page. A command is accepted at any time, also while an operation
runs, and the queue head starts when rule 21 lets it. An APB command is still issued
only in the step in which it starts, so for rule 21 it never waits for certain, and
the model may always take it as written later. A queued local fence and a held IOMMU
command wait for certain. When an IOMMU command completes, it raises the floors as an
APB command does and frees its place in the queue.

When a fence completes, the floor of every covered
core rises to it, and a request accepted later must be answered with a version at or
above its core's floor. A broadcast also raises the floor of every request still in
flight.

.. list-table:: Model contents
   :header-rows: 1

   * - Unit
     - Held in the model
   * - Core ports
     - per port one L1 entry, one miss-queue entry (state, drop mark with the number
       of its broadcast, no-L1 mark, floor, and with ``BOUND`` the walks it may still
       take) and one result with its count on its way from the response crossbar
   * - ist_shoot
     - the phase, the kind of fence, each target's pending done, the cores whose local
       fences the running operation carries, each core's queued fence, the cores
       blocked by a local fence, and with ``IOMMU`` the number of commands held in the
       IOMMU queue, the kind of work started last and the kinds started while the
       IOMMU queue head waited
   * - Walker pool
     - one walk context with its restart and no-fill marks and its count, one
       requester slot per port (waiting, merged, parked), the fill hold, and the fill
       presented to the router
   * - Walk cache
     - one non-leaf entry with its error state
   * - Router and slice
     - one fill queue standing for the router and slice fill queues, one fill between
       its read and its write, one set of ways, one scrub or drop queue entry, and the
       sweep's pending write of that set between its read and its write
   * - Giant array
     - one entry, used instead of the slice when the page is a 1 GiB leaf
   * - Errors
     - at most one injected error, correctable or uncorrectable, in a slice word, the
       walk cache or the giant entry

Phase 2 in the slice is two steps, the sweep's read of the set and its write of the
ways it found covered. Probes, fills, scrubs and drops can happen between them, so a
probe can still find the old translation after the read, and a fill can land in a way
the sweep has judged.

A count is held as its age, the number of broadcasts started since it was taken. A
walk's age is exact up to two and then too old. A mark and the result on its way to
the same entry age together, and only their order matters, so both step back by one
once either passes two, which keeps their order. A mark with no result on its way is
compared only with new results, whose age is at most two, so its ages of two and more
compare alike. A result without a mark only needs to know whether it is older than the
newest broadcast, so it keeps an age of at most one. Without ``OTHER`` every broadcast
marks a waiting entry again, and the state count is the same as with the ages capped
at two as before.

A correctable error in a flop-array entry is modelled as the worst case, an error in a
compared field that hides the entry from a fence's stored-bit compare while a lookup,
which confirms against the corrected word, still finds it. A probe that finds an
uncorrectable slice word queues its drop and misses, so the drop leads to a walk, and
a probe that finds a correctable word is answered and queues its scrub.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Checked as
   * - No translation older than a completed fence is filled
     - invariants on every slice word, the giant entry and the walk-cache entry
       against the last floor, on each L1 against its core's floor, and on every walk
       that may still fill and every fill in flight once the fence is done
   * - No translation older than a completed fence is answered
     - each response that a port consumes is checked against the floor of its request
       (raised by any broadcast that completed since), and each L1 hit against its
       core's floor
   * - A local fence never restarts a walk or reissues a probe
     - an error when a walk restarts, or a port drops a result, because of a mark that
       a local fence set
   * - No deadlock, and every request and fence completes
     - rumur's deadlock check and a liveness property: from every state, a state with
       no fence running, every miss-queue entry idle and the IOMMU queue empty can be
       reached
   * - Every request is answered exactly once
     - a second result for one miss-queue entry, a result for an entry with no probe
       out, and a requester slot that outlives its miss are errors
   * - One key never has two usable copies that differ
     - an invariant over the slice words
   * - A live walk's count is at most one broadcast behind the pool's
     - an invariant on every walk that no broadcast has marked
   * - The IOMMU queue head waits for at most one operation of each other kind
     - with ``IOMMU`` set, an error when a second local operation or a second APB
       command starts while the head waits
   * - A request walks at most once more than the broadcasts that cover it
     - with ``BOUND`` set, each miss-queue entry starts with one walk in hand and
       gains one for each covering broadcast that starts while it is outstanding. A broadcast
       that is already running when the request is accepted gives nothing. A walk
       start, a merge into an unmarked walk and each restart of a walk that holds it
       as a merged requester take one, and an error is reported when none is left. A
       merge into a marked walk is paid for by the restart.

The liveness check cannot see a stream of fences that keeps a request from ever being
answered, because it only asks that some path leads to completion. The third property
rules out the local form of that stream, the fence storm of the design review, and the
walk bound rules out the broadcast form of design review row N4. The walks a request
holds in hand are capped at ``CREDIT`` (two), which can only make the check stricter.

Left out
~~~~~~~~

The model has one walk context, so walks never run in parallel, and a miss that a
no-fill walk refuses waits until that walk ends. It has one page. Broadcasts of other
pages (``OTHER``) are modelled only by their counts, local fences always cover the
page, there are no ASID, VMID or core filters, and hart-local mode is not modelled,
since it only narrows sharing. There is one page size, so there are no suspects,
walks that a broadcast of a large page covers only if their leaf turns out large and
that wait for the leaf before they are marked or refreshed. A nested walk is not modelled separately,
because its G-stage reads are more reads of the same kind and a mark treats them the
same way. A/D updates, the watchdog, VMID slots and their sweeps, L1 errors,
pseudo-LRU, reset, Svinval batches and the broadcast command queue are left out.
Software does not change memory while a fence runs. Only two versions are explored.
Which queue heads an operation covers is not modelled, since every fence covers the
page, and the shoot unit testbench checks that choice against its own copy of the
rule. The clean runs other than ``fence_queue`` and ``fence_iommu`` issue local fences
only while the sequencer is idle, because queued fences triple the state count.

``fence_queue`` clears ``BCAST`` and runs no broadcasts, so it checks local fences that
merge with other local fences with two ports. A queued local fence that joins an APB or
IOMMU command, and a broadcast against entries that local fences marked while queued,
are checked only with one port, in ``fence_iommu``. With two ports and broadcasts, but
with local fences queued only behind other local fences, the run came to 12,706,570
states and took 750 s on the loaded machine with four threads, and with queueing
behind broadcasts too it came to 18,810,836 states before rule 18 was added.

The non-covering stream runs with one port (``fence_stream``), with the walk bound and
a page without a leaf. With two ports and no walk bound it explored 17.4 million
states in 292 s and had not finished its liveness check at 600 s, and with two ports
and a page without a leaf it was still in its liveness check at 300 s, so neither is in
``make model``.

IOMMU commands are checked in ``fence_iommu`` only, with one port, one slice way, two
versions, no errors, no giant page, no broadcasts of other pages, the walk bound, and a
queue of two commands where the design has four. With two ports and queued local
fences the same run had not finished at 49 million states, where it reached a 3 GB
memory cap after 375 s, and with two ports and local fences issued only while the
sequencer is idle it explored 18.4 million states in 146 s and had not proved its
liveness at 300 s, both on two threads. So no run checks an IOMMU command against a
requester merged into another port's walk or against the fences of two cores. The
queue is a count, because every command covers the page with the same operands, and
APB commands have no queue. The model therefore does not check the order of IOMMU
completions, the IOMMU reset, the reserved FORM, or that commands of the two sources
never merge. The formal proofs of ist_shoot with the IOMMU channel check the first
three, and the turn rule, in the RTL.

The runs are cut to stay under five minutes. The two-port runs keep one slice way,
because two ways with two ports came to 5,118,300 states and 296 s on the loaded
machine, before rule 18 was added. The check that one page never has two differing
slice words therefore runs with one port, as do the errors in slice words. The giant
page is checked with two ports and no error, and with one port and one error, because
two ports with an error explored about 9.5 million states and did not finish its
liveness check in five minutes. The walk bound is checked with one port
(``fence_bound``), the smallest size at which the race of review row N4 happens, so
``make model`` does not check the bound for a requester merged into another port's
walk. The same run with two ports passed every property, liveness included, once by
hand, with 12,383,510 states in 392 s on two threads, which is past the five-minute
limit. The models bound the walks of a request, not the cycles to its answer, which
the top-level tests measure.

The slice pipeline model
------------------------

Each rule firing is one clock cycle with these inputs: a probe for page A or B or
none, a fill offered (A with the new translation, A with the old one, B, or none), a
fence start (address or blind), the pseudo-LRU victim and the outcome queue's ready. A
separate rule flips a stored bit between cycles. Page A is the page the fence covers.
An old fill of A is never offered once the fence has started and never waits in the
input buffer at the start, which is what phase 1 promises, but it can be inside the
pipeline at the start.

In each cycle S3 works first on the words that its operation read in S1. A probe
compares and chooses, and it queues a scrub for a correctable word or a drop for an
uncorrectable one. A fill chooses the match way, else an invalid way, else the victim.
A fence marks the covered words for writing. Then S1 grants one operation. An input
says whether the cycle is open. In a closed cycle the fence's write or read (or blind
write) goes first. In an open cycle the order is fill write, fill read, scrub or drop,
probe, and the fence takes the cycle if none of them wants it. Initialization comes
before all. The free choice of open cycles covers every ratio that the RTL can use.
Every write goes through one procedure that marks the way as written for the
operations in S2 and S3, takes a way written by a fill out of the fence's pending
write, and cancels a queued scrub or drop of that way.

The table is one set of two ways. The two way groups are not separate, because each
way is its own RAM and every hazard here is between operations on one way. The fence is
an address fence (read, compare, write the matches) or a blind fence (write every
word). A fence by ASID behaves like an address fence on one set.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Checked as
   * - A covered entry never survives the fence's done
     - an invariant after done over every word and any queued scrub, and an error
       when a probe that entered S1 after done hits the old translation
   * - A stale scrub never rewrites a word that a later write changed
     - an error when a scrub or drop is written and the word no longer holds what it
       read
   * - The fence never erases a fill written after its read
     - an error when the fence write clears a way that a fill wrote since the fence's
       read
   * - No word is written by two writers in a cycle
     - an error when more than one writer is granted in a cycle. Every RAM write in
       the model comes from the S1 grant, so this holds by construction, and it stays
       in the model to catch a later change that writes from another stage
   * - No deadlock, and every probe, fill and fence finishes
     - a liveness property: from every state, a state with nothing in flight and no
       fence running can be reached
   * - Each probe gets exactly one outcome
     - an outcome needs a probe in flight, the in-flight count must equal the probes in
       S2 and S3, and S3 must find room in the outcome queue
   * - One key never has two usable words
     - an invariant over the two ways, and an error when two ways answer one key
       differently in S3

Left out
~~~~~~~~

The set hashes, the giant entry that travels with a probe, the slot sweep, the
difference between a hit and a miss outcome, and the pseudo-LRU state are left out.
The victim is chosen freely, which covers every pseudo-LRU state. There is one fence
per run, and initialization takes one cycle.

The VMID slot model
-------------------

In the full build a slice word carries a 5-bit VMID slot, and a VMID-wide fence
retires the slot of its VMID instead of sweeping the slices for it. The slot model
checks that this never lets one guest see another guest's translation, nor a
translation that a completed fence of its own VMID covered. It holds three VMIDs over
two slots (or two over one), so a third guest always has to wait for a slot, and each
VMID has one page in every slice, which software can change once.

A port takes a guest miss for any VMID and slice, and offers its probe only while the
VMID has a live slot, which it then carries. When the VMID has none, the port asks the
table, which maps any free slot or, with none free, retires a victim. The slice
answers a hit from a word whose slot matches, and a miss starts a walk that reads the
page when it starts. The walk answers the port and offers a fill. The slice accepts
the fill with the live slot of its VMID, or drops it when the VMID has none, and
writes it later. A VMID-wide fence marks the walks of its VMID no-fill, waits until no
fill waits in a slice, then retires the slot and completes, raising its VMID's floor.
Each slice sweeps in passes, one read of its one set and one write, and the table
frees a retired slot once every slice has swept it and no port holds it.

The rules
~~~~~~~~~

These are the rules of the slot protocol, each with its constant in the model. Rules
S3 and S4 repeat rules 6 and 1 of the fence model for slots.

.. list-table::
   :header-rows: 1
   :widths: 6 26 68

   * - No.
     - Constant
     - Rule
   * - S1
     - ``FIX_FILL_CHECK``
     - A fill is written only while the slot it took on acceptance is live.
   * - S2
     - ``FIX_FILL_VMID``
     - That slot must also still map the fill's VMID in the cycle of the write.
   * - S3
     - ``FIX_FILL_IDLE``
     - A fence retires its slot only when no fill waits in a slice, and the pool
       holds new fills from the fence's start until then.
   * - S4
     - ``FIX_NOFILL``
     - A fence marks the walks of its VMID no-fill. A marked walk answers its port but
       fills nothing.
   * - S5
     - ``FIX_SWEEP``
     - A retired slot is freed only after every slice has swept it.
   * - S6
     - ``FIX_SWEEP_MASK``
     - A sweep pass clears only the pending slots it took as its mask when it started.
       A slot retired during the pass stays pending for the next one.
   * - S7
     - ``FIX_HOLD``
     - A slot carried by an issued probe is not freed until the port consumes the
       answer.
   * - S8
     - ``FIX_PROBE_LIVE``
     - A slice answers a hit only while the probe's slot is live and maps the
       probe's VMID.
   * - S9
     - ``FIX_VICTIM``
     - With no slot free, the table retires a live slot that no port runs, preferring
       one that no port holds, while fewer unheld slots are retired than ports ask.

Rules S7 and S8 guard the same case, a probe whose slot was freed and given to
another VMID while the probe was on its way, so either alone is enough, and only the
run that removes both fails. Two runs by hand at the ``slots_base`` size, on one
thread, back this up. Without S8 the model passed every property (3,584,127 states,
205 s). Without S7 it explored all of about 11.4 million states in 350 s with no
error, but we stopped its liveness check unfinished. Neither run is part of
``make model``. The RTL keeps both rules, and the full VMID in the slice word is a
third guard. The model leaves that guard out so that the slot rules are
checked on their own.

What we had to decide
~~~~~~~~~~~~~~~~~~~~~

* A fill takes its slot when the slice accepts it, not when its walk starts, so a
  walk holds no slot. A fill whose VMID has no live slot at acceptance is dropped,
  and one that meets a retired or reused slot at its write is dropped too (S1, S2).
  A fill from a walk that started before a victim retirement can therefore land under
  the VMID's next slot. That is safe, because a fence in between would have marked the
  walk (S4).
* A fence completes without waiting for the sweep. Its slot's old words stay in the
  slices until the sweep, but only a probe issued before the retirement still carries
  the slot, and its request was accepted before the fence completed.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Checked as
   * - No answer to a VMID carries another VMID's translation
     - an error when a port consumes an answer whose translation belongs to another
       VMID
   * - No answer is older than a fence of its VMID that completed before the request
     - an error when a port consumes an answer below the floor its request took
   * - A live slot holds only its own VMID's current translations
     - an invariant over every slice word whose slot is live, against the slot's VMID
       and that VMID's floor
   * - A free slot is carried by nothing
     - an invariant that no slice word has a free slot and no sweep is pending for
       one. Probes are covered by the first property, because S7 is not needed on
       its own.
   * - Live VMIDs are unique
     - an invariant over the table
   * - No deadlock, and a port that waits for a slot gets one
     - rumur's deadlock check and a liveness property: from every state, a state with
       every miss-queue entry idle can be reached

The liveness property only asks for some path to completion, so it cannot show that
victim choice is fair or that two ports never take each other's slots for ever.

Left out
~~~~~~~~

The model has no L1, no broadcasts and no port marks, so a fence in it behaves as a
local VMID-wide fence, and a request accepted before a fence may get the old
translation. The fence model checks what broadcasts add. A fence of a VMID with no
live slot still marks its walks and completes. Walks are one per miss-queue entry and
never merge, the walker's reads are one atomic step, and parked requesters are not
modelled. The slot table's use order is left out, so any slot that rule S9 allows can
be the victim, which covers the least recently used one. The port's lookup and its
offer to the router are one step. Each slice has one set, so a sweep pass is one read
and one write, and the race of a fill with the sweep's read, rule 14 of the fence
model, is checked only there. ECC errors, address and ASID fences, and the giant
array are left out.

The sizes are cut to stay under five minutes. Two ports run with one way and one
slice. Two ways run with one port. Two slices run with two ports, one way, and two
VMIDs over one slot, because three VMIDs over two slots with two slices and one port
came to 7,505,323 states and 434 s on one thread on the loaded machine.

Results
-------

Every run below was made by one whole ``make model`` with ``THREADS=2`` and
``MODEL_JOBS=1`` on rumur v2025.02.02, on a shared machine under load (a load average
near 11 on eight cores when it started) and with the address space of each process
limited to 3 GB, and its times vary with that load. The runs
that clear a rule stop at their first error, so their state count is the count
explored when the error was found. The script runs them on one thread, so each one
always reports the same property. The whole of ``make model`` took 747 s of wall time
for its 47 runs. The twelve clean runs took 431 s of that, and the rest went into
compiling the verifiers and into the removal runs, which the script builds and runs
one at a time with ``MODEL_JOBS=1`` and four at a time by default. At a load average
near 33 an earlier whole run of the fence model, with a looser walk bound, took
1,453 s, and ``slice_pipe`` alone took 328 s there, past the five-minute limit. Each
run has a limit of 900 s (``MODEL_TIMEOUT``), which only guards against a run that
does not end. ``make model`` is not part of ``make ci``.

.. list-table::
   :header-rows: 1
   :widths: 22 34 24 10 10

   * - Run
     - Configuration
     - Result
     - States
     - Time
   * - ``fence_base``
     - 2 ports, 1 way, 2 versions, no errors, slice page
     - no error
     - 5,166,149
     - 89 s
   * - ``fence_ecc``
     - 1 port, 2 ways, 2 versions, 1 error, slice page
     - no error
     - 681,250
     - 10 s
   * - ``fence_giant``
     - 2 ports, 2 versions, no errors, giant page
     - no error
     - 3,522,151
     - 60 s
   * - ``fence_giant_ecc``
     - 1 port, 2 versions, 1 error, giant page
     - no error
     - 238,215
     - 3 s
   * - ``slice_pipe``
     - 1 set, 2 ways, 2 pages, 1 error, outcome queue of 2
     - no error
     - 159,121
     - 65 s
   * - ``fence_queue``
     - as fence_base, with local fences queued and joined, and no broadcasts
     - no error
     - 1,314,167
     - 22 s
   * - ``fence_bound``
     - 1 port, 1 way, 2 versions, no errors, slice page, walk bound
     - no error
     - 147,576
     - 1 s
   * - ``fence_stream``
     - as fence_bound, with broadcasts of another page and a page without a leaf
     - no error
     - 150,598
     - 2 s
   * - ``fence_iommu``
     - 1 port, 1 way, 2 versions, no errors, slice page, walk bound, local fences queued and joined, an IOMMU queue of 2
     - no error
     - 1,826,571
     - 24 s
   * - ``fence_no_mark_restart``
     - as fence_base, rule 3 cleared
     - fails as expected: "response older than the last covering fence before the request"
     - 50,474
     - 1 s
   * - ``fence_no_mark_nowc``
     - as fence_base, rule 1 (walk-cache fill) cleared
     - fails as expected: "no shared structure holds a translation older than the last fence"
     - 7,591
     - 0 s
   * - ``fence_no_local_nofill``
     - as fence_base, rule 1 (slice fill) cleared
     - fails as expected: "no walk that may still fill carries an old translation after a fence"
     - 14,367
     - 0 s
   * - ``fence_no_nofill_merge``
     - as fence_base, rule 2 cleared
     - fails as expected: "no L1 holds a translation older than its core's last fence"
     - 46,789
     - 0 s
   * - ``fence_no_fill_idle``
     - as fence_base, rule 6 cleared
     - fails as expected: "no fill in flight is older than the last fence"
     - 29,348
     - 0 s
   * - ``fence_no_port_mark``
     - as fence_base, rule 8 (broadcast drop) cleared
     - fails as expected: "response older than the last covering fence before the request"
     - 53,172
     - 1 s
   * - ``fence_no_port_nol1``
     - as fence_base, rule 8 (local no-L1 mark) cleared
     - fails as expected: "no L1 holds a translation older than its core's last fence"
     - 27,531
     - 0 s
   * - ``fence_no_remark``
     - as fence_base, rule 4 cleared
     - fails as expected: "deadlock"
     - 54,419
     - 0 s
   * - ``fence_local_redo``
     - as fence_base, local fences restart and reissue
     - fails as expected: "a local fence restarts a walk"
     - 290
     - 0 s
   * - ``fence_no_err_fence``
     - as fence_ecc, rule 12 cleared
     - fails as expected: "no shared structure holds a translation older than the last fence"
     - 3,652
     - 0 s
   * - ``fence_no_scrub_cancel``
     - as fence_ecc, rule 11 (fence cancel) cleared
     - fails as expected: "no shared structure holds a translation older than the last fence"
     - 125,655
     - 1 s
   * - ``fence_late_join``
     - as fence_base, rule 16 cleared
     - fails as expected: "no L1 holds a translation older than its core's last fence"
     - 69,364
     - 0 s
   * - ``fence_merge_one_port``
     - as fence_queue, rule 17 cleared
     - fails as expected: "no L1 holds a translation older than its core's last fence"
     - 183,208
     - 2 s
   * - ``fence_drop_every_answer``
     - as fence_bound, rule 18 cleared (every marked result dropped)
     - fails as expected: "a request walks more than once for each covering broadcast"
     - 7,697
     - 0 s
   * - ``fence_count_wraps``
     - as fence_bound, rule 18 with a two-bit wrapping count
     - fails as expected: "response older than the last covering fence before the request"
     - 107,426
     - 0 s
   * - ``fence_stream_aged``
     - as fence_stream, rule 19 cleared
     - fails as expected: "a request walks more than once for each covering broadcast"
     - 96,764
     - 0 s
   * - ``fence_iommu_early``
     - as fence_iommu, rule 20 (completion after phase 3) cleared
     - fails as expected: "no shared structure holds a translation older than the last fence"
     - 18,675
     - 0 s
   * - ``fence_iommu_uncounted``
     - as fence_iommu, rule 20 (counted as a broadcast) cleared
     - fails as expected: "response older than the last covering fence before the request"
     - 103,782
     - 1 s
   * - ``fence_iommu_gentle``
     - as fence_iommu, rule 20 (restart and reissue) cleared
     - fails as expected: "response older than the last covering fence before the request"
     - 57,990
     - 0 s
   * - ``fence_iommu_priority``
     - as fence_iommu, rule 21 cleared (fixed priority)
     - fails as expected: "an IOMMU command waits behind two operations of one other kind"
     - 2,681
     - 0 s
   * - ``slice_no_fence_nofill``
     - as slice_pipe, rule 10 (fence entry) cleared
     - fails as expected: "a covered word never survives the fence"
     - 1,550
     - 0 s
   * - ``slice_no_one_fill``
     - as slice_pipe, rule 10 (one fill) cleared
     - fails as expected: "one key never has two usable words"
     - 35,808
     - 4 s
   * - ``slice_no_cancel_write``
     - as slice_pipe, rule 11 (write cancel) cleared
     - fails as expected: "scrub rewrites a word changed after its read"
     - 15,746
     - 2 s
   * - ``slice_no_credit``
     - as slice_pipe, rule 13 cleared
     - fails as expected: "outcome queue full at S3, the pipeline would stall"
     - 1,774
     - 0 s
   * - ``fence_no_sweep_spare``
     - as fence_base, rule 14 cleared
     - fails as expected: "the sweep erases a fill written after its read"
     - 104,734
     - 1 s
   * - ``slice_no_sweep_spare``
     - as slice_pipe, rule 14 cleared
     - fails as expected: "the fence write erases a fill written after its read"
     - 37,969
     - 9 s
   * - ``slice_spare_any_write``
     - as slice_pipe, rule 15 cleared (every write spares its way)
     - fails as expected: "a covered word never survives the fence"
     - 39,931
     - 9 s
   * - ``slots_base``
     - 2 ports, 1 slice, 1 way, 3 VMIDs over 2 slots
     - no error
     - 3,633,804
     - 125 s
   * - ``slots_ways``
     - 1 port, 1 slice, 2 ways, 3 VMIDs over 2 slots
     - no error
     - 419,870
     - 7 s
   * - ``slots_slices``
     - 2 ports, 2 slices, 1 way, 2 VMIDs over 1 slot
     - no error
     - 846,259
     - 23 s
   * - ``slots_no_fill_check``
     - as slots_ways, rule S1 cleared
     - fails as expected: "a free slot is in no slice word and owes no sweep"
     - 73,937
     - 1 s
   * - ``slots_fill_live_only``
     - as slots_ways, rule S2 cleared
     - fails as expected: "a live slot's words hold its VMID at or above the last fence"
     - 92,961
     - 2 s
   * - ``slots_no_fill_idle``
     - as slots_ways, rule S3 cleared
     - fails as expected: "a live slot's words hold its VMID at or above the last fence"
     - 10,377
     - 0 s
   * - ``slots_no_nofill``
     - as slots_ways, rule S4 cleared
     - fails as expected: "a live slot's words hold its VMID at or above the last fence"
     - 8,081
     - 1 s
   * - ``slots_no_sweep``
     - as slots_ways, rule S5 cleared
     - fails as expected: "a free slot is in no slice word and owes no sweep"
     - 4,308
     - 0 s
   * - ``slots_sweep_all``
     - as slots_ways, rule S6 cleared
     - fails as expected: "a free slot is in no slice word and owes no sweep"
     - 24,075
     - 0 s
   * - ``slots_no_hold_no_live``
     - as slots_base, rules S7 and S8 cleared
     - fails as expected: "an answer carries the translation of another VMID"
     - 323,600
     - 5 s
   * - ``slots_no_victim``
     - as slots_ways, rule S9 cleared and no fences
     - fails as expected: "deadlock"
     - 1,199
     - 0 s

Counterexamples
---------------

Each run that clears a rule found the fault below. Each fault is also a test case for
the simulation testbench, under the name in the last column.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Run
     - What happens without the rule
     - Test case
   * - ``fence_no_mark_restart``
     - A walk has read the non-leaf PTE when software moves it, and a broadcast marks
       the walk and completes. A request accepted after the completion misses, merges
       into the marked walk, and the walk answers it from the old leaf table, so the
       core gets the old translation and its L1 keeps it. Fixed by rule 3, and the
       refusal of merges in rule 2 would fix it as well.
     - ``fence_merge_into_marked_walk``
   * - ``fence_no_mark_nowc``
     - A walk's non-leaf read is outstanding while software moves the PTE and a fence
       invalidates the walk cache and completes. The read then returns the old pointer
       and the walk writes it into the walk cache, where later walks find the old leaf
       table. Fixed by rule 1.
     - ``fence_marked_walk_wc_fill``
   * - ``fence_no_local_nofill``
     - A walk's non-leaf read is outstanding when software moves the PTE and core 0
       runs SFENCE.VMA, which marks the walk and completes. The read returns the old
       pointer, the walk reads the old leaf, and it would fill the slice with the old
       translation after the fence. Fixed by rule 1.
     - ``local_fence_walk_no_fill``
   * - ``fence_no_nofill_merge``
     - Core 1 takes a request that misses its L1 but has not issued its probe when
       software moves the PTE and core 1 fences. The fence marks a walk that core 0
       started, and the waiting entry gets no mark because it has no probe out. After
       completion the probe misses the clean slice and merges into the no-fill walk,
       which answers with the old leaf, and core 1's L1 keeps it after its own fence.
       Fixed by rule 2.
     - ``local_fence_merge_into_nofill_walk``
   * - ``fence_no_fill_idle``
     - A walk that read the old leaf presents its fill just as a fence starts. The
       router takes it, the pool gives its done because its own output is empty, the
       slice invalidates before the fill arrives, and the old fill is written after
       completion. Fixed by rule 6.
     - ``fence_fill_in_router``
   * - ``fence_no_port_mark``
     - A walk answers a port with the old translation, and the result waits in the
       response crossbar while a broadcast runs all three phases. The port then takes
       it and answers its core with the old translation after the broadcast has
       completed. Fixed by rule 8.
     - ``fence_result_in_crossbar``
   * - ``fence_no_port_nol1``
     - Core 0's miss is merged into a walk that has read and filled the old leaf when
       software moves the PTE and core 0 fences. The fence marks the walk no-fill, and
       after completion the walk answers core 0 with the old leaf, which is allowed for
       a request accepted before the fence. Without the mark the answer also fills
       core 0's L1, and later L1 hits return the old translation. Fixed by rule 8.
     - ``local_fence_answer_skips_l1``
   * - ``fence_no_remark``
     - A first broadcast marks a walk, which restarts. A second broadcast finds it
       restarted and waits in phase 1 for its answer, but the pool holds back the
       walk's fill from the phase-1 start until its done, so neither can move. Fixed by
       rule 4.
     - ``fence_second_fence_on_restarted_walk``
   * - ``fence_local_redo``
     - With the earlier rule, a local fence marks walks to restart and miss-queue
       entries to reissue as a broadcast does. The first local fence that meets a walk
       in flight restarts it. A core that fences back to back with misses out keeps
       restarting its own walks, which is the fence storm of the design review. Fixed
       by rules 1 and 8.
     - ``fence_storm``
   * - ``fence_no_err_fence``
     - A walk-cache entry that points at the old leaf table takes a single-bit error
       in a compared field. The fence's stored-bit compare misses it, and after
       completion a lookup confirms it against the corrected word and uses it. Fixed
       by rule 12.
     - ``fence_wc_error_hides_entry``
   * - ``fence_no_scrub_cancel``
     - A probe finds a correctable error in a slice word and queues its scrub. Software
       changes the page and fences, the slice invalidates the word and the fence
       completes, and then the queued scrub writes the old word back. Fixed by rule 11
       (the fence's write cancels it).
     - ``fence_scrub_after_fence``
   * - ``fence_late_join``
     - Core 1 fills its L1 from the old translation. Software changes the page and
       core 0 fences. Core 1 fences while phase 3 runs, after its port has been
       passed over, and joins. Both fences complete with core 1's L1 still holding
       the old translation. Fixed by rule 16.
     - ``merge_random`` (shoot unit)
   * - ``fence_merge_one_port``
     - Both cores hold the old translation in their L1 and queue a fence behind a
       running one. The fence of core 0 starts and core 1's joins, but phase 3 clears
       only core 0's L1, and core 1's fence is acknowledged with the old entry still
       in place. Fixed by rule 17.
     - ``merge_random`` (shoot unit)
   * - ``slice_no_fence_nofill``
     - An old fill of A is in S3 when a blind fence enters S1 and writes both ways
       invalid. The fill writes its word in the next cycle and survives the done
       (review row R3). Fixed by rule 10.
     - ``slice_fence_behind_fill``
   * - ``slice_no_one_fill``
     - Fills of A and B are in the pipeline together and each reads the set before
       the other writes, so both choose the invalid way 0 and B overwrites A. A second
       fill of B reads while the first one's write is pending, finds no match and takes
       way 1, so B is in both ways. Fixed by rule 10.
     - ``slice_fills_back_to_back``
   * - ``slice_no_cancel_write``
     - A probe reads a word of A with a correctable error. While the probe is in S2
       and S3 a fill writes the new translation into that way, and S3 then queues a
       scrub that would write the old word over the fill. Fixed by rule 11 (the window
       starts at the read).
     - ``slice_scrub_behind_fill``
   * - ``slice_no_credit``
     - Probes are accepted in back-to-back cycles while the outcome queue is not
       drained, and a probe reaches S3 with the queue full, so S3 would have to stall.
       Fixed by rule 13.
     - ``slice_outcome_queue_full``
   * - ``fence_no_sweep_spare``
     - A broadcast restarts a walk, and phase 2 reads the slice set. The restarted walk
       reads the current leaf and its fill is written into the set before the sweep's
       write, which then erases the new translation. Fixed by rule 14.
     - ``sweep_fill_race``
   * - ``slice_no_sweep_spare``
     - The fence reads a word of A. A fill of A with the new translation, taken after
       the fence's start, replaces that word in an open cycle, and the fence write then
       clears the new word. Fixed by rule 14.
     - ``sweep_fill_race``
   * - ``slice_spare_any_write``
     - A word of A with a correctable error is read by the fence and then by a probe,
       whose scrub lands in an open cycle before the fence write. If the scrub spared
       the way, the old word of A would survive the done. Fixed by rule 15.
     - ``sweep_repair_race``
   * - ``fence_drop_every_answer``
     - A broadcast has passed phase 2 when a request misses, and phase 3 marks the
       entry while its probe is out. The walk for it starts after the broadcast did,
       reads the new translation, sends its fill and answers, and the port drops that
       answer because of the mark. The reissued probe reaches the slice ahead of the
       fill and misses, so the request walks twice for a broadcast that arrived before
       it. Fixed by rule 18, which keeps the answer of a walk that started after the
       broadcast. A walk that the broadcast restarts meets the same drop.
     - ``bcast_answer_kept``, ``bcast_answer_stream``
   * - ``fence_count_wraps``
     - A walk answers the old translation and the result waits in the response
       crossbar. Software moves the PTE, and three broadcasts run in turn, each
       marking the entry. With a two-bit count that wraps, the result's count then
       reads as newer than the third mark, and the port answers the core with the old
       translation after all three have completed. Fixed by rule 18, whose compare
       must not wrap.
     - none, because the testbench cannot hold a result inside the block. The RTL
       keeps its compare exact within limits that the microarchitecture describes.
   * - ``fence_stream_aged``
     - A covering broadcast marks a waiting miss of a page without a leaf, and the
       walk for it starts after the broadcast. Three broadcasts of another page follow.
       Each ages the walk's count, so the walk answers too old, the port's mark drops
       the page fault, and the reissued probe misses and walks again, which is more
       walks than the one covering broadcast allows. Fixed by rule 19.
     - none yet. Design review row L1 names the top-level stream test that covers it
   * - ``fence_iommu_early``
     - A walk reads the old leaf and presents its fill while an IOMMU command waits in
       its queue. The command starts, the fill is written into the slice, and the
       completion is given once the pool is done, before the slice has swept its set,
       so the old word is still there after the completion. Fixed by rule 20.
     - ``top:iommu_forms``, which asks every page again after each completion
   * - ``fence_iommu_uncounted``
     - A walk answers the old translation, and the result waits in the response
       crossbar while an IOMMU command runs all three phases. The command is not
       counted, so the port's mark takes the result for one read after the command and
       keeps it, and the core gets the old translation after the completion. Fixed by
       rule 20.
     - none for IOMMU commands. ``fence_result_in_crossbar`` shows the case for an APB
       command, whose fence operation an IOMMU command shares
   * - ``fence_iommu_gentle``
     - An IOMMU command marks a walk no-fill, as a local fence would, while its
       non-leaf read of the moved PTE is outstanding. After the completion the walk
       reads the old leaf and answers its requester with it. Fixed by rule 20.
     - ``full:iommu_nested``, with the walk waiting on a G-stage read
   * - ``fence_iommu_priority``
     - An IOMMU command is accepted, and with local fences ahead of APB and IOMMU
       commands by fixed priority, one local fence and then another start before it.
       A core that keeps fencing holds the command back for as long as it goes on.
       Fixed by rule 21.
     - ``iommu_race``, and the formal proof of one followed IOMMU request
   * - ``slots_no_fill_check``
     - A walk of VMID 1 offers its fill, and the slice accepts it with slot 0. The
       table retires slot 0 as a victim for another VMID, the sweep reads the set, and
       the fill is written under the retired slot. The sweep spares the way it has
       just written and ends, and slot 0 is freed with VMID 1's word in it, so the next
       VMID mapped to slot 0 would hit it. Fixed by rule S1.
     - ``unit:slots:late_fill`` (fills racing the retirement of their slot)
   * - ``slots_fill_live_only``
     - As above, but the sweep ends and slot 0 is freed and mapped to VMID 0 before
       the fill of VMID 1 is written. The slot is live, so the write goes ahead and
       slot 0 holds VMID 1's translation. Fixed by rule S2.
     - ``unit:slots:late_fill``, ``top_full:vmid_late_fill``
   * - ``slots_no_fill_idle``
     - A walk of VMID 1 reads the page, software changes it, and the walk offers its
       fill. A fence of VMID 1 retires slot 0 and completes while the fill still waits
       in the slice. A new miss of VMID 1 maps slot 1, and the slice accepts the old
       fill with slot 1. Fixed by rule S3.
     - none for slots
   * - ``slots_no_nofill``
     - As above, but the walk is still reading when the fence runs, and it offers its
       old fill after the completion. Fixed by rule S4.
     - none for slots
   * - ``slots_no_sweep``
     - A fence of VMID 1 retires slot 0 while the slice holds a word of VMID 1 under
       it, and the slot is freed at once with the word still there. Fixed by rule S5.
     - ``unit:slots:retire_fence``
   * - ``slots_sweep_all``
     - A slot is retired after a sweep pass has read the set, and the end of that pass
       clears every pending sweep, so the slot is freed with its words unswept. Fixed
       by rule S6.
     - none
   * - ``slots_no_hold_no_live``
     - Port 0 issues a probe of VMID 1 with slot 1. A fence of VMID 1 retires slot 1,
       the slice sweeps it and the table frees it and maps it for VMID 0 on port 1,
       whose walk fills slot 1. Port 0's probe then reaches the slice and hits VMID 0's
       word. Fixed by rule S7 or rule S8.
     - ``unit:slots:held``, ``unit:slots:retire_fence``
   * - ``slots_no_victim``
     - Without fences, a port that needs a third VMID finds both slots live and waits
       for ever. Fixed by rule S9.
     - ``unit:slots:exhaust``

The fence cases run at the top level, with the memory model's latency and the fence's
start chosen to reproduce the order of events above (``bcast_answer_kept`` sweeps the
command's issue cycle over the walk instead), and they check the scoreboard's
floor rule on every response. For a broadcast the floor of a request still in flight
rises at completion. The slice cases run in the slice testbench, driving fills,
probes, fence starts and injections in the cycles above.
