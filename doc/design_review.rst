Design review
=============

The plan was reviewed before design work by readers who had only the requirements and
the plan, and who worked concrete cases through it. Each row below is a fault that
they could show, with the fix now in the architecture and the test or model run that
covers it. Test names are written as ``top:<name>`` for a top-level test,
``unit:<unit>:<name>`` for a unit testbench and ``model:<name>`` for a run of
``model/run.sh``.

Faults found in the plan
------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 11 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Cores 0 and 1 both run ASID 0 with different page tables. Core 1's walk fills a
       slice and core 0 then hits core 1's translation. Separately, a V=1 request under
       vsatp Bare could merge with a V=1 Sv39 request for the same page number.
     - data corruption
     - Entries and merge keys carry the core number, compared in hart-local mode (the
       reset state). Global mode shares entries. Stage kind and modes are part of every
       tag and merge key.
     - ``top:hart_local``, ``top:global_mode``, ``top_full:r1_merge``
   * - R2
     - A guest store finds D clear in both the VS leaf and the G-stage leaf, and the VS
       table page is write-protected in the G-stage. A single AtomicCompare per walk
       writes the protected page and leaves G-stage D clear, so dirty tracking loses
       the write.
     - data corruption
     - One AtomicCompare for each PTE that needs A or D, in walk order, with the W check
       and D of the table page's G-stage leaf before the VS leaf is written. A nested
       walk can issue six.
     - ``top_full:svadu_r2_d_both`` (order of the AtomicCompares seen on AW),
       ``top_full:svadu_r2_gstage_wp``, ``top_full:svadu_merged_load_store``,
       ``top_full:svadu_two_stage_random``, and the update order in the C model
       (``model_unit``)
   * - R3
     - A fill from before a fence is in S2 when an address fence enters S1 behind it.
       The fence reads the set before the fill writes, finds nothing, and the old fill
       survives completion.
     - data corruption
     - The pool gives its phase-1 done only when every earlier fill has been written,
       and a fence enters S1 only with no fill in the pipeline.
     - ``model:slice_no_fence_nofill``, ``model:fence_no_fill_idle``,
       ``unit:slice:slice_fence_behind_fill``, ``top:fence_race``
   * - R4
     - A broadcast HFENCE.GVMA with one GPA must clear every two-stage entry of its
       VMID, which is a 512-cycle sweep against the 60-cycle target. A guest fence of
       every ASID of one VMID is the same sweep against 400 cycles.
     - missed target
     - VMID slots in the full build. Slice words carry a 5-bit slot beside the VMID, a
       guest fence of one VMID retires the slot at once, and the slices sweep it in the
       background.
     - ``top:bcast_latency_addr``, ``top:bcast_latency_all``,
       ``top_full:bcast_latency_gvma_addr``, ``top_full:bcast_latency_vvma_addr``,
       ``top_full:bcast_latency_vmid``, ``top_full:vmid_many`` (more VMIDs than slots,
       fails its coverage floors), ``unit:slots:retire_fence``, ``unit:slots:exhaust``,
       ``unit:slots:held_full``
   * - R5
     - An L1 hit and a miss response fall due in the same cycle on the core's one
       answer slot. One is lost, or the miss waits for ever behind a stream of hits.
     - lost response or hang
     - Router results wait in a two-entry buffer, and the port refuses one new request
       while a result waits.
     - ``unit:core_port:answer_wait``, ``top:fence_storm``
   * - R6
     - A single-bit flip makes a giant-array tag match another GiB and the corrected
       word is then used. A flipped VMID bit in a GPA-to-HPA entry lets it escape a
       fence that compares stored bits, and it hits later once corrected.
     - data corruption
     - Flop arrays compare stored bits and confirm a match against the corrected word,
       dropping a mismatch. Slices compare corrected words.
     - ``unit:router:giant``, ``unit:walk_cache:vmid_flip_fence``, ``top_full:r6_vmid_flip``,
       ``top:r6_asid_flip`` (both with neighbours on level-1 tables of their own in the
       first-stage walk-cache phase)
   * - R7
     - A guest store to a page that the G-stage write-protects, after a load filled the
       two-stage entry. The cached entry has no GPA, so htval would be zero.
     - missed requirement
     - A guest-page fault found on a cached entry becomes a forced walk, which reports
       the GPA.
     - ``top_full:guest_faults`` (a guest-page fault found on an L1 hit and on a slice
       hit, with the GPA checked)
   * - R8
     - The block is reset in mid-traffic. Accepted requests are never answered, the
       PMP copies are lost so every walk then fails, and AXI responses from before the
       reset land on reused IDs.
     - missed requirement
     - Reset abandons accepted work and the port tells the core, which reissues. The
       ports ask their cores to resend PMP entries. The AXI partner is reset with the
       block.
     - ``top:reset_traffic``, ``top:apb_first_cycle`` and ``top_full:apb_first_cycle``
       (APB accesses in the first cycle after a reset in mid-traffic)
   * - R9
     - A stuck bit trips the correctable-error threshold, and flushing the array costs
       up to 2,048 walks and repeats, because the bit stays stuck.
     - missed target
     - The threshold only raises an interrupt. A word whose error returns after its
       scrub goes on a per-array retire list, and a word counts once until scrubbed.
     - ``unit:slice:stuck_retire``, ``unit:router:giant`` (stuck entries),
       ``unit:walk_cache:stuck_first_stage``, ``stuck_g_stage`` and ``stuck_gpa``,
       ``unit:core_port:retire``, ``unit:ras``, ``top:campaign``,
       ``top:stuck_bit_retire`` (L1 entries listed, full list and clearing over APB,
       and slice and giant injections that are corrected and never listed, because an
       injection only changes a word as it is filled)
   * - R10
     - Eight ports with one probe each for a random slice reach only about five per
       cycle because of head-of-line blocking, an eight-entry miss queue leaves too
       few waiting misses, and fills sharing the L1's one search port cap a port at
       0.5 per cycle.
     - missed target
     - iSLIP-style allocation, sixteen-entry miss queues with 128 requester slots, and
       a second L1 search port for fills.
     - ``top:perf_tput_4k``
   * - R11
     - Every broadcast in a stream of unrelated page shootdowns kills a faulting walk,
       because phase 3 marks every miss in flight, and a loop of SFENCE.VMA x0 keeps
       restarting a nested walk.
     - hang
     - Phase 3 marks only covered misses, and unrelated fences leave a walk alone. A
       covering fence restarts a walk once, and the answer bound counts one walk for
       each covering fence, so the walk finishes once covering fences stop.
     - ``top:fence_storm``, ``unit:walker:fence_storm``, ``model:fence_local_redo``,
       ``top:fence_stream_unrelated``, ``top:fence_stream_covering`` and their
       ``top_full:`` runs, which add nested walks, ``unit:walker:bcast_region``
       (broadcasts for the next page of a walk's region), and ``top:bcast_region_rule``
       and ``top_full:bcast_region_rule`` (a command for another page of a large leaf
       while the walk waits on that leaf)

Changes to the requirements' microarchitecture
----------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 11 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - With four miss-queue entries, eight ports at an eight-cycle miss latency cap the
       block at 32 / 8 = 4 translations per cycle.
     - missed target
     - Sixteen entries (see R10).
     - ``top:perf_tput_4k``
   * - D2
     - A double-bit error in an L1 entry with one parity bit passes the check, and the
       core gets a wrong translation.
     - data corruption
     - L1 entries carry SEC-DED check bits, used for detection only.
     - ``unit:core_port:inject``, ``top:inject_l1``, ``top:campaign``
   * - D3
     - A broadcast marks a nested walk as no-fill and completes, and the walk then
       answers its requester with the old translation.
     - data corruption
     - A marked walk neither fills nor answers, and restarts from the root.
     - ``model:fence_no_mark_restart``, ``unit:walker:nested_fence``,
       ``top_full:bcast_during_gstage_read``
   * - D4
     - Probing the 4 KiB set and then the 2 MiB set costs two slice cycles per
       translation, which caps eight slices at four per cycle.
     - missed target
     - Two way groups addressed separately, one for each page size of a region.
     - ``top:perf_tput_mix``

Faults found in the second review
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 11 30 24

   * - Row
     - Failing case
     - Severity
     - Fix and status
     - Covered by
   * - S1
     - A guest maps a 2 MiB page onto 4 KiB G-stage pages, so the slice holds 4 KiB
       pieces of it. An HFENCE.VVMA for another address in the 2 MiB page misses the
       pieces that do not hold that address.
     - data corruption
     - Entries keep the VS leaf size (``leaf_size``) and address fences compare at it
       in the L1s, the walks and the giant array. In the slices every guest address
       fence with a VMID retires the VMID's slot, so the pieces in other sets go with
       it. A guest address fence without a VMID still sweeps every set and compares
       the leaf size.
     - ``top_full:split_superpage``, ``unit:slice:split_superpage_fence``,
       ``unit:slots:fence_kinds``
   * - S2
     - A walk for a VMID whose slot is retired and then reused fills late, and its
       entry lands under the slot's new VMID.
     - data corruption
     - A fill takes its slot in the slice from the live mappings and is written only
       if that slot still maps its VMID, so it can never land under another VMID. A
       retired slot is freed only after a sweep in every slice that started after the
       retirement, and once no port holds a probe that carried it. Walks and parked
       requests hold no slot. The full VMID in the slice word is a second guard.
     - ``top_full:vmid_late_fill``, ``unit:slots:late_fill``, ``unit:slots:held``
   * - S3
     - Software makes a 4 KiB page part of a 2 MiB superpage. The L1 keeps the 4 KiB
       entry, a miss on the same region fills the 2 MiB entry, and two entries then
       match one address in the CAM.
     - data corruption
     - Each L1 fill invalidates every overlapping entry. Fixed.
     - ``unit:core_port:overlap``
   * - S4
     - Software fences one 4 KiB region of a NAPOT range, and an L1 rebuilds the whole
       64 KiB page from the piece of a neighbouring region in a slice.
     - none
     - Not a fault. The Svnapot extension requires software to fence every 4 KiB
       region of the range (or fence with rs1 = x0) when it changes the mapping, and
       until then either translation may be used. The test generator follows that
       rule.
     - ``top:random`` (its generator fences every region), ``top:napot_fence_every_region``
   * - S5
     - A single-bit error in a compared field hides a walk-cache or giant entry from
       a fence's stored-bit compare, and the next lookup corrects the word and uses
       the old entry.
     - data corruption
     - Every fence also invalidates entries whose check bits show an error. Fixed.
     - ``model:fence_no_err_fence``, ``unit:walk_cache:asid_flip_fence``,
       ``unit:router:giant``
   * - S6
     - A second fence that waits for a restarted walk's answer misses the 60-cycle
       and 400-cycle targets, and with the fill hold of phase 1 it never ends.
     - missed target
     - Every covering fence marks and restarts the walk without waiting, and the
       answer bound counts one restart per covering fence. Fixed.
     - ``model:fence_no_remark``, ``top:bcast_latency_addr``

Review of the native build as built
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 11 30 24

   * - Row
     - Failing case
     - Severity
     - Fix and status
     - Covered by
   * - N1
     - Eight ports missing every cycle on slice-resident pages. The port refused one
       request for every buffered router response, even when a missing request left
       its answer slot free, so each port took at most one miss every two cycles.
     - missed target
     - A buffered response takes any answer slot that the lookup path leaves free, and
       a request is refused only when the head response has waited two cycles or the
       buffer is full. Fixed.
     - ``top:perf_tput_4k``, ``top:perf_tput_mix``, ``unit:core_port:miss_stream``,
       ``unit:core_port:answer_wait``
   * - N2
     - A core with misses outstanding fences again each time its last fence completes.
       Every fence restarted the covered walks and reissued the covered misses, and the
       new walks took longer than the gap between fences, so requests were never
       answered.
     - hang
     - Local fences never restart or reissue. A covered walk is marked no-fill and still
       answers the requests it holds, and a covered miss-queue entry answers its core
       without filling the L1. Only broadcasts restart walks and reissue probes. Fixed.
     - ``top:fence_storm``, ``top:fence_stale``, ``unit:core_port:fence_storm``,
       ``unit:walker:fence_storm``, ``model:fence_local_redo``,
       ``model:fence_no_local_nofill``, ``model:fence_no_nofill_merge``,
       ``model:fence_no_port_nol1``
   * - N3
     - Every L1 entry was re-encoded every cycle to find errors, about eighty SEC-DED
       encoders per port.
     - area
     - One codeword check per lookup, on the selected word, and more than one match is
       treated as an error. Fixed.
     - ``unit:core_port:inject``, ``unit:core_port:inject_match``, ``top:inject_l1``,
       ``make synth``
   * - N4
     - Eight cores under random traffic in hart-local mode, each fencing its own pages.
       No unit compared the core of a fence, so every local fence marked the walks of
       all cores no-fill and removed their slice words, and most requests walked. In
       the native build every H-form fence also swept the slices although no V = 1
       entry exists there, and the sequencer was busy most of the time.
     - missed target
     - In hart-local mode a local operation carries its member cores, and walks, walk
       caches, the giant array and slice address and ASID fences remove only entries
       of those cores. A blind sweep still clears every core. Native H forms are
       acknowledged without running. The shoot unit tests pass. The slice test
       ``core_fence`` and the top-level tests have not been run on it yet.
     - ``top:random``, ``top:fence_race``, ``unit:slice:core_fence``,
       ``unit:shoot:merge_random``
   * - N5
     - With core-compared fences, core 1 walks pages of ASID 9 from its own tables,
       and software sets global mode after one core's fence of every entry, as the
       interface allowed. That fence no longer removes core 1's walk-cache and
       giant-array entries or marks its walks, so in global mode core 0 can use a
       translation built from core 1's tables.
     - data corruption
     - A CTRL write that sets GLOBAL runs a flush of every entry of every core before
       global mode takes effect, and requests are served in hart-local mode until then.
       Clearing GLOBAL takes effect at once. The shoot unit test passes, and the
       top-level test has not been run yet.
     - ``top:global_switch``, ``unit:shoot:mode_switch``
   * - N6
     - A broadcast covers a page that a request waits on. Phase 1 restarts the walk, the
       restarted walk answers before phase 3 reaches the port, and phase 3 then drops
       that fresh answer and reissues the probe, so the broadcast costs two walks. Under
       a stream of covering broadcasts a request in the walker test was answered 49
       times in 40,000 cycles and every answer was dropped.
     - hang under broadcast streams, answer bound broken
     - The walker pool, the slices, the giant array and the ports count broadcasts.
       Every result carries the count of the state it was read from (the walk's start
       or latest restart, or the slice and giant reads of a hit), and a port drops a
       marked entry's result only when it is older than the marking broadcast. Narrow
       counts are compared modulo their width, a walk that outlives eight broadcasts
       gives results older than any broadcast, and a port mark older than 24 broadcasts
       drops only those.
     - ``top:fence_stream_covering`` (seeds 1 to 3, both builds),
       ``top:bcast_answer_spaced`` (seeds 1 to 3, both builds),
       ``unit:walker:answer_race``, ``unit:walker:bcast_late_port``

Review of the feature-complete block
------------------------------------

Found by reading the RTL, the README and a clean-clone CI run of the block with every
feature built, and by the checks added for the release. Each row names the test or run
that shows the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 30 11 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The 48-entry DTLB's pseudo-LRU was a 64-leaf tree that folded victims 48 to 63
       back onto 32 to 47. Leaves 48 to 63 were never touched, so once any of entries 32
       to 47 was touched the upper half always gave entry 32. With N = 48 alone, touching
       0 to 47 and then making 2,000 victim fills chose entry 32 1,000 times and entries
       33 to 47 never, so under pressure the DTLB worked as 33 entries.
     - lost capacity
     - A pseudo-LRU that serves every entry when N is not a power of two: subtrees of
       equal size under a root that keeps their use order, with the next victims kept in
       registers. Every L1, the giant array and the walk caches use it.
     - ``unit:plru`` at N = 32, 48 and 64 (every entry chosen within N victim fills, the
       last touched never the victim), ``top:dtlb_capacity`` in both builds, and the
       pseudo-LRU proof of ``make formal``
   * - C2
     - ist_core_port had 126 ps (full) and 192 ps (native) of pre-placement slack from
       the DTLB fill slot through the pseudo-LRU victim to the next slot, and the full
       ist_walk_cache 349 ps from the GPA-to-HPA tree into the entry data, against the
       375 ps that every unit must keep.
     - timing
     - The next victim is kept in a register, computed from the tree after each touch,
       and a fill ahead steers it by its own bits. The DTLB fill search finds the lowest
       free slot with a tree of pairs.
     - ``make synth``: 757.9 ps native and 601.7 ps full for the port, 527.7 ps for the
       native walk cache and 484.4 ps for the full walk cache (the last with the port
       delays of the earlier scripts)
   * - C3
     - A store merged into a load's walk got the entry back with D clear and was sent to a
       walk of its own, which could merge into another load's walk. While loads kept
       missing on the page, for example with fences of the page between them, the store
       was never answered.
     - hang
     - A store or AMO under hardware A/D updating merges or parks only with a walk started
       by a store or AMO of the same privilege, V and status bits. Otherwise it walks
       beside the others and sets D itself. It is sent back for D at most once, after a
       cached entry with D clear.
     - ``unit:walker:store_among_loads`` (fails on the earlier RTL after six tries),
       ``unit:walker:merge_load_store``, ``top:svadu_store_under_loads`` (which did not
       fail on the earlier RTL)
   * - C4
     - The throughput target counted L1 hits: 3,210 of the 55,026 answers in the 4 KiB
       window were hits, which left 5.18 misses per cycle.
     - measurement
     - Only answers that missed the L1 count, and the hits are printed beside them.
     - ``top:perf_tput_4k``, ``top:perf_tput_mix``
   * - C5
     - Seven cores load one ASID's pages from the CTRL write that sets GLOBAL. Walks that
       start after the switch's flush has marked the pool are hart-local, and their fills
       land after the flush has cleared the slice set or giant entry. Two cores' words for
       one page survive, and once global mode takes effect a probe hits both
       (``a_one_hit_group1`` in a slice, ``a_no_double_match`` in the giant array, on
       three of three seeds).
     - data corruption
     - Slices and the giant array place fills without the core compare from the CTRL
       write on, while probes compare the core until global mode takes effect. A fill
       during the switch replaces any core's word for its page.
     - ``top:global_switch_traffic`` (seeds 1 to 3), ``unit:slice:global_switch_fill``
   * - C6
     - Port delays were measured from the clock at the port. Once the clock tree was
       built, every path from an input port to a flop of ist_slice showed about -200 ps
       of hold, and clock-tree synthesis stopped after inserting 11,006 hold buffers.
     - layout failure
     - The SDC takes port delays from the clock at one of the unit's own flops, since the
       neighbouring units sit on the same balanced tree.
     - ``make pnr``: after clock-tree synthesis ist_slice has no setup or hold
       violation; ist_regs and ist_mem pass with at least 23.5 ps of hold slack at both
       corners
   * - C7
     - ist_ras was synthesized with its default of 26 error sources while the top gives it
       28, so its synthesis row was not the design's.
     - measurement
     - make synth maps every unit with the parameters that the top gives it, and a port
       width that differs at the link fails the run.
     - ``make synth``
   * - C8
     - No test reset the block while a core fence was outstanding, so reset in
       mid-traffic was tested only without fences.
     - missed requirement
     - New test ``reset_fences``. Its first-cycle check follows row C12.
     - ``top:reset_fences``, cover point ``c_reset_with_fence_open``
   * - C9
     - No test wrote CTRL to clear GLOBAL, or cleared it while the flush of a switch ran.
     - missed requirement
     - New test ``global_clear``, which passes.
     - ``top:global_clear``, cover point ``c_global_mode_cleared``
   * - C10
     - No top-level test makes a walk-cache word stuck, and no full-build test with A/D
       updates gives an AtomicCompare's R before its B.
     - coverage gap
     - New tests ``stuck_walk_cache_word``, which sets one stored walk-cache bit from the
       testbench, and ``svadu_b_late``, for which the AXI model holds B back after R.
     - ``top:stuck_walk_cache_word``, ``full:stuck_walk_cache_word``,
       ``full:svadu_b_late``, ``full:svadu_b_late_random``
   * - C11
     - The full-build list has no reset-under-traffic or watchdog test, and a cover
       point of both builds counted when either build reached it.
     - coverage gap
     - The full list runs ``reset_traffic``, ``reset_fences``, ``watchdog``,
       ``stuck_bit_retire``, ``regs`` and ``faults``, and each build is judged on its
       own points.
     - ``full:reset_traffic``, ``full:reset_fences``, ``full:watchdog``,
       ``full:stuck_bit_retire``, ``full:regs``, ``full:faults``

Review of the release candidate
-------------------------------

Found by reading the RTL changed since the feature-complete review, the README and a
clean-clone CI run, and by the first timing of the whole top.

.. list-table::
   :header-rows: 1
   :widths: 5 30 11 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C12
     - The interface specification said that a request in the first cycle after
       initialization is accepted, and also that a blocking fence holds the request
       channel. Fences are accepted during initialization, so in ``reset_fences`` a
       fence accepted then was still open in that cycle and the check failed.
     - specification conflict
     - The first-cycle rule yields to every condition of request ready, an open
       blocking fence or SFENCE.INVAL.IR included. The testbench check follows it. No
       RTL change.
     - ``top:reset_fences`` and ``full:reset_fences`` pass. The full build's refusals
       that remained were the testbench fault of row C20.
   * - C13
     - PORT_ID and SLICE_ID were parameters, so each of the eight ports and eight slices
       was its own netlist. Timing the top took sixteen large runs, and the native ports
       differed by up to 230 ps of slack between instances.
     - timing closure cost
     - The instance number is an input strap (``i_port_id``, ``i_slice_id``) tied at the
       top, with an assertion that it never changes. One netlist of each unit kind.
     - ``make synth`` (one port and one slice per build, the top linked from them);
       unit suites of the port, slice and slot table; ``make formal``;
       ``make equiv-slice``
   * - C14
     - The mutant table had no row on the pseudo-LRU, the split slice modules, the store
       join rule, the flush before global mode or the L1's lowest-set search.
     - test strength unknown
     - Rows 57 to 70, drawn with seed 6 from those files and line ranges.
     - ``make mutants`` (13 killed, 1 proven); new slice test ``fence_queued_error``
   * - C15
     - ``bcast_answer_kept`` and ``bcast_answer_stream`` dated a broadcast's completion
       from a flop inside the design, and the stream test's bound could not fail while
       covering broadcasts came faster than one walk.
     - weak test
     - Completion from BCAST_COMPLETED over APB or the interrupt. New test
       ``bcast_answer_spaced`` spaces the covering broadcasts by more than one walk.
     - ``top:bcast_answer_spaced``, ``full:bcast_answer_spaced`` (seeds 1 to 3), and
       the deliberate test bug of "Deliberate test bugs at the top level" in the
       verification document
   * - C16
     - eqy's ``sat`` strategy passes a register fault that is not equivalent, and the
       split-slice proof and the mutant proofs used it.
     - unsound proof
     - Every eqy script proves its partitions with SymbiYosys.
     - ``make equiv-slice``, ``make mutants`` (rows 25 and 64)
   * - C17
     - ``r6_vmid_flip`` and ``r6_asid_flip`` passed on copies whose fences keep a word
       with a flipped ASID or VMID bit, because the first neighbour to ask drops the word
       and gets a correct answer.
     - weak test
     - Each step checks that the array's error count does not move after the fence, and
       local fences are waited for.
     - ``top:r6_asid_flip``, ``full:r6_vmid_flip`` against the deliberate test bugs of
       "Flipped ASID and VMID bits" in the verification document
   * - C18
     - The full-build top, timed whole before placement, fails the 2.5 ns clock between
       units: the walker's GPA fill into the GPA-to-HPA cache (-544.9 ps), and the VMID
       slot view through a core port's probe into the router's giant-array pseudo-LRU and
       probe register (-436.6 ps). The walk cache alone has 234.4 ps on its GPA retire
       input.
     - timing
     - Each walk cache registers a fill, encoded, and writes it in the next cycle; a
       fill that meets a fence start or a running fence in either cycle is dropped, so
       no fill lands while a fence runs. The miss queue keeps whether each entry's slot
       is live in a flop from the previous cycle's view; a slot live in one cycle is at
       worst retired in the next, never freed, so a probe carrying it misses in its
       slice (the slot-table proof's environment now lets a port hold a slot that was
       live in the cycle before the issue). The walk caches pick the first match with a
       prefix tree, the G-stage and GPA caches leave retired entries out after the pick,
       and the mapper's delay target is the clock less the input delay and the margin.
     - ``make synth``, ``make test`` (walk cache, core port and slot suites, top suites
       of both builds; ``slots:port_retire_waiting_port`` now allows the old slot in the
       cycle after the retirement only), ``make formal`` (``shoot_slots``)
   * - C19
     - The late-fill and covering-command tests took the latest answer to an address on
       a core as the answer to the request under test. Another VMID asking for the same
       address on that core could stand in for it, so the test could report a correct
       answer as stale, or pass a stale one. Seen once as a false failure of
       ``vmid_late_fill`` seed 3.
     - weak test
     - The answer must match the request's address and its satp, vsatp, hgatp and V.
     - ``full:vmid_late_fill``, ``full:bcast_during_gstage_read``,
       ``top:fence_stream_covering``
   * - C20
     - The core model cleared its record of an open blocking fence or SFENCE.INVAL.IR at
       the done of such a fence even when the next one had been accepted in that same
       cycle, which the sequencer allows because its busy flag drops with the done. The
       first-cycle check of row C12 then reported a refusal that the open fence explains
       (the full build's ``reset_fences`` failure listed before, and native
       ``reset_fences`` once the walk-cache timing changed), and the check that ready
       stays low under a blocking fence was skipped for that fence.
     - weak test
     - Open blocking and channel-holding fences are taken from the fences still
       outstanding after each done. A debug copy of the testbench printed the sequencer's
       busy flags and the core's fence records at the refusal, which showed the
       SFENCE.VMA accepted in the done cycle of an SFENCE.INVAL.IR.
     - ``top:reset_fences``, ``full:reset_fences``
   * - C21
     - The full-build top, timed whole, keeps 330.4 ps of slack where we keep 375 ps: a
       core port's miss-queue valid through the probe selection and the giant lookup
       into the giant array's pseudo-LRU, and the VMID slot view through a slice's fill
       slot check and write mask into its repair slots (367.8 ps).
     - timing
     - A giant hit touches the pseudo-LRU in the cycle after its lookup, from the
       router's probe register, which only changes the next victim. A slice fill whose
       slot died between acceptance and write is written as an invalid word into its
       way, so the write mask, the S2 and S3 hazards and the repair cancels no longer
       depend on the slot view. A scrub still cannot bring back a word of a retired
       slot, because the pass invalidates a word only after reading it and any later
       write cancels a queued scrub.
     - ``make synth`` (units of the full build; the top not yet), ``unit:slice``
       (``slot_repair_race``, ``slot_fill_race`` and their deliberate test bugs),
       ``unit:router``

Review of release 1.0 and of the IOMMU invalidation plan
--------------------------------------------------------

Row L1 was found by reading the release's RTL and specification. Rows I1 to I4 were
found by a reviewer who read only the requirements, the plan with its IOMMU section, and
the specification documents of the block.

.. list-table::
   :header-rows: 1
   :widths: 5 30 11 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - A load to a page with no valid leaf is marked by a covering broadcast, which
       restarts its walk. Broadcasts of other pages then run back to back, about one
       every 20 cycles. The walk outlives eight broadcasts and gives a ``too_old``
       fault, the port's mark drops it, the fault fills no slice, and the reissued probe
       walks again for as long as the stream lasts.
     - answer bound broken under broadcast streams
     - A walk that phase 1 finds not covered, and that is not a suspect waiting for its
       leaf, takes the new count as a restarted walk does, so a live walk's count is
       never more than one behind the pool's.
     - ``unit:walker`` (count tests), ``top:bcast_stream_uncovered``,
       ``full:bcast_stream_uncovered``, ``make model`` (fence model with a
       non-covering stream, and the old rule failing)
   * - I1
     - A hypervisor unmaps guest memory page by page with FORM 2 commands of one VMID
       with ADDR. Each restarts every walk of the VMID whose final GPA is not yet known,
       so a miss of the VMID outside the range is restarted every few cycles.
     - hang of uncovered guest requests under streams
     - A two-stage walk is covered by a G-stage address command only when it has used a
       G-stage translation of that page, as a table page or as its final GPA, compared
       at the G-stage leaf size. Slice and L1 entries of the VMID are still dropped and
       ports still mark every two-stage miss of the VMID.
     - ``unit:walker`` (``bcast_gvma_stream``), ``full:bcast_stream_gvma_pages``,
       ``full:gvma_addr_cover``, the model's unit cases of FORM 2 with ADDR
   * - I2
     - Sixteen walks of one VMID hold every walk context while FORM 1 commands of that
       VMID arrive back to back. Each restarts every walk before its root read returns,
       so a host request that no command covers never gets a walker.
     - hang of uncovered requests under covering streams
     - A walk that a broadcast restarts gives up its context once its memory accesses
       return, and its requesters rejoin the waiting list behind those already waiting.
     - ``unit:walker``, ``top:bcast_stream_walkers``, ``full:bcast_stream_walkers``
   * - I3
     - The IOMMU sends ID 2 for page A, resets alone and sends ID 2 for page B. The
       block completes the old ID 2 first and the IOMMU takes it for B's completion,
       while cores can still use B's old translation.
     - wrong translation, duplicated completion
     - The IOMMU channel has a synchronous reset input of its own. While it is asserted
       request ready is low, and the completions of requests accepted before it are
       suppressed while their invalidations still run.
     - ``unit:shoot`` (IOMMU reset cases), ``top:iommu_reset``, ``full:iommu_reset``,
       ``make formal`` (``shoot``)
   * - I4
     - FORM 1 or 2 without a VMID reads and writes every slice set, about 600 cycles
       against 60 for an address and 400 for every ASID. The start bounds counted two
       sources, and the APB targets did not exclude IOMMU commands.
     - missed target, specification gap
     - A guest command without a VMID retires every live slot, and one sweep pass drops
       every slot retired at its start. The start bounds are restated for three kinds
       of waiting work, and each source's targets are measured with the other idle.
     - ``unit:slots``, ``top:bcast_latency_forms``, ``full:bcast_latency_forms``,
       ``top:iommu_latency``, ``full:iommu_latency``, ``top:iommu_race``,
       ``full:iommu_race``
   * - C22
     - A nested walk with its G-stage leaf read in flight at a FORM 2 command with an
       address becomes a suspect and is marked when the old leaf comes back, but the
       same read still filled the GPA-to-HPA cache. The command had already completed,
       so no fence dropped the fill, and the walk that the marked walk's requesters
       started next hit the old leaf. Found by ``iommu_nested`` and ``gvma_addr_cover``
       as old physical addresses after completion.
     - wrong translation
     - A suspect's read fills no walk cache.
     - ``full:iommu_nested``, ``full:gvma_addr_cover``, ``full:bcast_stream_gvma_pages``
   * - C23
     - ``make synth`` of the full walker gives -766 ps from the registered rejoin winner
       through a compare of every slot and the 128-way round-robin pick of rejoining
       requester slots, whose negations, mask subtraction and encoder are each a chain as
       long as the vector.
     - missed timing, blocks layout
     - The round-robin arbiter finds its grant with prefix trees and encodes it with an
       OR tree, and the rejoin pick leaves out last cycle's winner by its registered
       grant bit. A rejoining slot is pushed at most 129 cycles after its walk gives up
       its context.
     - ``make synth`` (full ist_walker), ``make pnr`` (ist_walker, ist_router,
       ist_shoot, ist_shoot_slots), ``unit:walker`` (``a_rejoin_wait``),
       ``make formal`` (``rr_arb``)
   * - C24
     - A G-only request (vsatp Bare) with VA 0xFF00_0000_0000_1000 under Sv39x4 is
       answered by its port with cause 21 and gpa 0x1000, the VA cut to 56 bits, which
       names another guest page.
     - wrong faulting address
     - The port's direct answer of a VA too wide for the G stage gives gpa 0. The
       reference model gave the same wrong value and was corrected.
     - ``unit:core_port`` (``guest_range``), ``full:g_only_wide_va``
   * - C25
     - Native FORM 1 or 2 commands with an address, from APB or the IOMMU, take 278 to
       307 cycles with 16 walks in flight, because a slice without VMID slots sweeps
       every set for a guest fence although the native build keeps no guest words.
     - missed target
     - A slice without slots finishes a guest fence in the next cycle. The slice bench
       tests guest words on a slice with slots, the only configuration that has them.
     - ``unit:slice`` (``guest_fence_no_slots``), ``top:native_guest_form_latency``,
       ``top:iommu_latency``
   * - C26
     - In global mode core 0 with menvcfg.PBMTE set walks a leaf with PBMT = 1, and core 1
       with PBMTE clear then loads the page. The slice hit answers core 1 with the
       translation instead of its page fault. Merged walks, giant entries, GPA-to-HPA
       hits and first-stage walk-cache entries that skip a G-stage leaf do the same for
       the VS and G stages.
     - wrong translation
     - Entries record whether their first-stage leaf or any G-stage leaf of their walk had
       PBMT not zero, and a lookup takes such an entry as a miss for a requester whose
       own enable is clear. Walks merge only requests with equal enables, a GPA-to-HPA
       hit with PBMT is read again under a clear menvcfg.PBMTE, and a walk past such a
       G-stage leaf fills no further first-stage walk-cache entries.
     - ``unit:slice`` (``pbmte``, ``random_pbmt``), ``unit:walker`` (``merge_pbmte``,
       ``nested_pbmte``), ``top:global_pbmte``, ``full:global_pbmte``
   * - C27
     - A store and a load of one page merge into one walk, and the store's D update fails
       (SLVERR on the AtomicCompare, a PMP write denial, or a G-stage leaf without W for
       the VS leaf's implicit store). The load takes access fault 5 or guest-page fault
       21 with implicit_write, where alone it translates.
     - wrong answer
     - A merged requester takes the walk's fault only if the failed update set A or a D
       that its own access needs. Any other requester is answered from the leaf of a
       single-stage walk, or walks again after a nested or G-only walk.
     - ``unit:walker`` (``merge_fail_*``, ``nested_merge_*``),
       ``full:merged_load_failed_update``
   * - C28
     - ``make synth`` of the full top gives 348.7 ps where we keep 375 ps, on 80
       endpoints from a port's miss-queue valid bits through the oldest-entry pick and
       the probe's field select into the router's giant lookup and probe register. The
       select was a chain of sixteen priority muxes. The top had kept 419.8 ps before
       the fence compare lost an argument that every caller set to 0, a change that
       left the logic equal.
     - missed timing margin
     - The oldest entry of a slice is one-hot (assertion ``a_one_oldest``), so each
       probe is an AND-OR of the entries' fields under that pick.
     - ``make synth`` (full ist_core_port and ist_top), ``unit:core_port``,
       ``make formal`` (``core_port_missq``), ``make pnr`` (ist_core_port)
   * - C29
     - After row C27, a load that needs no bit of a nested or G-only walk's failed
       update was told to probe again (``RES_RETRY``). Its next miss could merge into,
       or park behind, the walk of the next store of its page, which failed the same
       way. With stores of the page failing one every two or five cycles in global
       mode, a load was answered only after the stores stopped, 12,816 cycles after
       acceptance, where the answer bound gives two walks of about 500 cycles and the
       wait for a walker.
     - hang (unbounded wait)
     - Such a requester stays in the pool: it goes back to the waiting queue and walks
       alone, without merging or parking. A load or fetch parked behind a walk whose
       failed update set D alone does the same when that walk ends. A walk sets A and D
       only for its own request, so a slot is sent back at most once (assertion
       ``a_alone_once``).
     - ``full:load_in_store_stream`` (global mode with a refused VS leaf update and
       with a failing final G-stage leaf update, hart-local mode with the load's own
       core storing), ``unit:walker`` (``nested_park_wp``, ``nested_merge_*``, which
       count the walks and allow no port retry)
