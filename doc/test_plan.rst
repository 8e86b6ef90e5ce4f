Test plan
=========

The block is verified against one reference model, written in C from the interface
specification and called from the testbenches over DPI. The model walks the same
sparse memory image that the AXI model serves and applies every fence, and the
scoreboard of the top-level testbench checks every response of every core against it.
The hardest units (core port, router, slice, walker, walk caches, ist_mem, ist_pmp,
ist_shoot, the VMID slot table, ist_ras and ist_regs) also have testbenches of their
own. The reference model's single-stage walks are cross-checked against QEMU.

This page lists what the tests must reach. Each feature of the interface specification,
each corner case and invariant of the requirements, and each resource at its limit has
cover points, and each cover point names the tests that reach it. ``make coverage`` runs
every suite of ``make test`` on instrumented builds, prints the hit count of every cover
point in each build and fails when one of them is never reached. Test names are written
as ``top:<name>`` for a top-level test of the native build, ``full:<name>`` for one of
the full build and ``unit:<unit>:<name>`` for a unit testbench.

Cover points
------------

The cover points live in ``dv/tb/ist_tb_cover.sv``, which the top-level builds of
``make coverage`` bind into the testbench. Most of them watch only the block's ports and
what the testbench knows (its own memory model and the requests it has sent). Three
groups cannot be seen at the ports, so they are bound into a unit instead:

* the error reports of every array, taken at the inputs of ist_ras, because the error
  log holds only the first error;
* the walk watchdog and the number of busy walk contexts, also at ist_ras;
* a broadcast that covers a nested walk while it waits on a G-stage read, inside
  ist_walker_step, because only the walker knows which read a walk waits on.

A cover property is named ``c_<what>``. A covergroup bin is named
``<group>.<coverpoint>.<bin>``, for example ``cg_answer.cp_mode_size.sv48_512g``. Groups
and properties whose name ends in ``guest`` or that sit in a ``g_full`` block exist in
the full build only, and every other point exists in both builds. Each build must reach
every point it has, so a point of both builds is judged in each of them, and a point that
one build leaves unreached is listed as a known gap of that build.

Code coverage
-------------

Verilator's line coverage is taken over every RTL file from the unit suites and both
top-level suites, and merged per build. A unit testbench that is built with the
configuration package of one build counts in that build, and one that uses no
configuration package (the router and its giant array) counts in both. The targets are
90% of the lines and 90% of the branches of each build. The figures are per source
location, summed over every instance, so a line is hit when any instance reaches it.

Verilator puts a point at the head of every block and on every arm of an ``if``, a
``case`` (``default`` included) and a ``?:``, and an ``if`` without ``else`` gets a
point for its implicit ``else``. We count those arms as branches. A line counts as hit
when a point that lists it among its statements was reached. Expressions inside an arm
are not split into conditions, so a branch figure says that each arm was taken, not that
each term of its condition was seen both ways.

Exclusions are listed in ``dv/coverage_exclusions.tsv``, one row each with the build it
applies to, the file, the scope, a pattern of the source line and the reason. A row
that matches no point fails ``make coverage``, so a row cannot outlive the code it was
written for.

.. list-table::
   :header-rows: 1

   * - Scope
     - Points excluded
   * - ``tail``
     - from the first line that matches the pattern to the end of the module
   * - ``function``
     - from the matching line to the end of its function
   * - ``line``
     - every point on a matching line
   * - an arm (``if``, ``else``, ``case``, ``cond_then``, ``cond_else``)
     - that arm only, on a matching line

Features of the interface specification
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Feature
     - Cover points
     - Tests that reach them
   * - Translation, every access type and outcome
     - ``cg_answer.cp_access_outcome``: fetch, load, store, AMO and HLVX, each answered
       with a translation, an access fault and a page fault
     - ``top:faults``, ``top:access_faults``, ``top:random``
   * - Privilege and untranslated requests
     - ``cg_answer.cp_priv`` (U and S), ``cg_answer.cp_untranslated`` (M-mode, Bare, and
       the access fault of a VA with bits 63:56 set)
     - ``top:faults``, ``top:random``
   * - Page sizes of each mode
     - ``cg_answer.cp_mode_size``: 4 KiB, 64 KiB, 2 MiB and 1 GiB in Sv39 and Sv48, and
       512 GiB in Sv48
     - ``top:sizes``, ``top:faults``
   * - Svpbmt pass-through
     - ``cg_answer.cp_pbmt``: PMA, NC and IO
     - ``top:random``, ``top:sizes``
   * - L1 hits and hits under misses
     - ``cg_answer.cp_l1_hit`` (ITLB and DTLB answers two cycles after acceptance),
       ``c_hit_under_miss``
     - ``top:hit_under_miss``, ``top:random_fast``
   * - Two-stage translation (full build)
     - ``cg_guest.cp_stages``: each pair of VS mode and G mode other than Bare over
       Bare, ``cg_guest.cp_size``
     - ``full:two_stage_sizes``, ``full:two_stage_random``
   * - Guest-page faults (full build)
     - ``cg_guest.cp_guest_fault`` per access type, ``cg_guest.cp_implicit``: final
       GPA, implicit table read and implicit table write
     - ``full:guest_faults``, ``full:svadu_r2_gstage_wp``
   * - G-only requests (full build) whose VA is wider than the G stage, answered with
       ``gpa`` = 0
     - ``cg_guest.cp_guest_fault`` (fetch, load and store)
     - ``full:g_only_wide_va``
   * - Hardware A/D updating (full build)
     - ``c_atomic_incr``, ``c_atomic_wrap``, ``c_atomic_r_before_b``,
       ``c_atomic_b_before_r``, ``c_atomic_r_with_b``, ``c_atomic_compare_fails``,
       ``c_atomic_decerr``
     - ``full:svadu_r2_d_both``, ``full:svadu_compare_fail``,
       ``full:svadu_atomic_decerr``, ``full:svadu_two_stage_random``,
       ``full:svadu_b_late`` and ``full:svadu_b_late_random`` (B held back after R)
   * - Local fences
     - ``cg_fence.cp_insn`` (all eight instructions), ``cg_fence.cp_sfence`` (no
       operand, address, ASID, both), ``cg_fence_guest.cp_hfence_vvma`` and
       ``cg_fence_guest.cp_hfence_gvma`` (full build)
     - ``top:fence_race``, ``top:random``, ``full:local_fence_latency``
   * - Fences meeting requests and each other
     - ``c_blocking_fence_with_requests_open``, ``c_two_cores_fence_same_cycle``,
       ``c_request_after_address_fence_of_its_page``
     - ``top:fence_race``, ``top:fence_storm``, ``top:fence_stale``
   * - Broadcast commands
     - ``cg_bcast.cp_vma`` (every operand form), ``cg_bcast.cp_irq``,
       ``cg_bcast_guest.cp_vvma`` and ``cg_bcast_guest.cp_gvma`` (full build),
       ``c_bcast_irq``, ``c_bcast_hold``, ``c_bcast_addr_over_open_request``
     - ``top:bcast_random``, ``top:bcast_queue_full``, ``top:bcast_irq_reset``,
       ``full:bcast_latency_vmid``, ``top:bcast_latency_forms``, ``full:bcast_latency_forms``
   * - Broadcast streams that do not cover a request
     - ``c_bcast_answer_after_eight_uncovering``: an answer to a request that was open
       while eight or more commands were accepted that cannot cover it (another page or
       ASID for a first-stage request, FORM 0 or another VMID for a guest request)
     - ``top:bcast_stream_uncovered``, ``full:bcast_stream_uncovered``,
       ``top:bcast_random``, ``full:vmid_many``
   * - G-stage address commands against guest requests (full build)
     - ``c_bcast_gvma_addr_over_guest_request``: FORM 2 with ADDR accepted while a guest
       request of its VMID is open
     - ``full:bcast_stream_gvma_pages``, ``full:gvma_addr_cover``,
       ``unit:walker:bcast_gvma_table``
   * - IOMMU invalidation channel
     - ``cg_iommu.cp_form`` (FORM 0, 1, 2 and the reserved FORM 3, each accepted),
       ``cg_iommu.cp_vma`` (every operand set of FORM 0), ``c_iommu_accepted``,
       ``c_iommu_reserved_form_completed``
     - ``top:iommu_forms``, ``top:iommu_queue``, ``full:iommu_forms``,
       ``top:random``, ``full:two_stage_random``
   * - Native FORM 1 and 2 commands with ADDR, from APB and from the IOMMU, each
       within the single-address target with sixteen walks in flight
     - ``cg_iommu.cp_form`` (FORM 1 and 2), ``c_bcast_irq``, ``c_all_walkers_busy``
     - ``top:native_guest_form_latency``
   * - Hart-local and global modes
     - ``c_global_mode_set``, ``c_global_mode_cleared``, ``c_two_cores_one_page``
     - ``top:global_switch``, ``top:global_clear``, ``top:merge``
   * - PBMTE of each core in global mode: first stage, and in the full build the VS
       stage under henvcfg.PBMTE and the G stage under menvcfg.PBMTE
     - ``c_global_mode_set``, ``c_two_cores_one_page``
     - ``top:global_pbmte``, ``full:global_pbmte``
   * - PMP channel
     - ``c_pmp_resync_answered``, ``c_pmp_write_in_traffic``
     - every top-level test, ``top:access_faults``
   * - AXI4 master
     - ``c_axi_read_out_of_order``, ``c_axi_read_stalled``, ``c_axi_read_slverr``,
       ``c_axi_read_decerr``
     - ``top:random``, ``top:access_faults``, ``top:bus_error_levels``
   * - APB slave and interrupts
     - ``c_apb_pslverr``, ``c_ras_irq``, ``c_bcast_irq``
     - ``top:regs``, ``top:ce_threshold``, ``top:bcast_queue_full``, ``full:regs``
   * - Errors and recovery
     - ``cg_error.cp_uncorrectable``, ``cg_error.cp_corrected`` and
       ``cg_error.cp_stuck`` per array kind (no corrected bin for the L1s, which only
       detect), and the same for the G-stage and GPA-to-HPA caches in
       ``cg_error_guest`` (full build)
     - ``top:campaign``, ``top:inject_l1``, ``top:stuck_bit_retire``,
       ``top:stuck_slice_word``, ``top:stuck_giant_word``, ``full:campaign``,
       ``full:stuck_bit_retire``, and ``top:stuck_walk_cache_word`` and
       ``full:stuck_walk_cache_word`` for the stuck walk-cache bins (the first-stage
       cache in both builds, the G-stage and GPA-to-HPA caches in the full build)
   * - Walk watchdog
     - ``c_watchdog_expiry``
     - ``top:watchdog``, ``top:watchdog_late``, ``full:watchdog``

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Corner case
     - Cover point
     - Tests that reach it
   * - A broadcast invalidation arrives while a nested walk for the same VA waits on a
       G-stage read
     - ``c_corner_bcast_nested_g_read``: a walk of both stages is marked by a broadcast
       while it waits on a G-stage read
     - ``full:bcast_during_gstage_read``, ``full:bcast_latency_nested``,
       ``full:iommu_nested``
   * - Merged load, store and fetch requesters where only one of them needs an A/D
       update
     - ``c_corner_merged_load_store_fetch_update``: an AtomicCompare is issued while
       one core holds a load, a store and a fetch of one page
     - ``full:svadu_merged_load_store``, ``unit:walker:merge_fail_r``,
       ``unit:walker:merge_fail_needed``, ``unit:walker:nested_merge_wp``,
       ``unit:walker:nested_merge_needed``
   * - A misaligned superpage PPN
     - ``c_corner_misaligned_superpage``: a page fault whose leaf in the memory model is
       a superpage with PPN bits set below its size
     - ``top:faults``, ``top:no_aw_native``, ``full:faults``
   * - An uncorrectable error in a walk-cache entry shared by three merged walks
     - ``c_corner_wc_ue_three_walks``: a walk cache reports an uncorrectable error
       while three or more walks are live
     - ``top:wc_ue_shared_s1``, ``full:wc_ue_shared_g``, ``full:wc_ue_shared_gpa``
   * - SLVERR returned to an AtomicCompare
     - ``c_corner_atomic_slverr``: SLVERR on the R beat or the B response of an
       AtomicCompare
     - ``full:svadu_atomic_slverr``, ``unit:walker:merge_fail_b``,
       ``unit:walker:merge_fail_both``, ``unit:walker:nested_merge_vs_error``,
       ``unit:walker:nested_merge_g_error``
   * - A load merged into the walk of a store whose A/D update fails, by SLVERR on the
       AtomicCompare or by a G-stage leaf without W over the VS leaf's table page
     - ``c_corner_atomic_slverr``
     - ``full:merged_load_failed_update``, ``unit:walker:nested_merge_wp``
   * - A load that needs no bit of a failed update of a nested walk, merged into it or
       parked behind it, while stores of its page keep failing the same update in
       global mode and in hart-local mode: answered within two walks and the wait for a
       walker
     - no cover point: the test itself requires 20 or more failing stores of the page
       while the load waits
     - ``full:load_in_store_stream``, ``unit:walker:nested_park_wp``
   * - A load parked behind a walk of its page that a local fence of another core, or of
       its own core, marks no-fill in global mode: the walk answers its merged requests,
       the load probes again, misses and walks, within the rest of the marked walk, the
       wait for a walker and its own walk; without a fence it finds the walk's slice
       entry and reads no PTE
     - no cover point: the test itself requires, for each fence and without one, a
       round in which the load parked, the walk was marked while it was parked and the
       load walked again
     - ``top:park_local_fence``, ``full:park_local_fence``

Invariants
----------

The three invariants of the requirements are checked on every response rather than
sampled. The scoreboard compares each answer with the model's walk of memory at some
point since the last covering fence, each core model flags a tag answered twice or never
answered within the bound, and the fence tests check the guarantee at completion. The
cover points show that the cases which make the checks meaningful occur.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Invariant
     - Cover points
     - Tests that reach them
   * - After an invalidation completes, nothing returns a translation that it covered
     - ``c_request_after_address_fence_of_its_page``,
       ``c_bcast_addr_over_open_request``
     - ``top:fence_stale``, ``top:bcast_random``, ``top:bcast_answer_kept``
   * - Every response equals the model's walk at some point between the last covering
       fence and the request
     - ``c_blocking_fence_with_requests_open``, ``c_bcast_addr_over_open_request``
     - ``top:random``, ``top:fence_race``
   * - Every request is answered exactly once within a bound
     - ``c_answer_after_1000_cycles``, ``c_reset_with_requests_open``,
       ``c_bcast_answer_after_eight_uncovering``, ``c_bcast_refused_sixteen_open``
     - ``top:random``, ``top:reset_traffic``, ``top:bcast_answer_spaced``,
       ``top:bcast_stream_uncovered``, ``top:bcast_stream_walkers``,
       ``full:bcast_stream_walkers``, ``full:bcast_stream_gvma_pages``

Resources at their limits
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Resource
     - Cover point
     - Tests that reach it
   * - Miss queue of a port (16 entries)
     - ``c_missq_full_refuses``: a request refused while its core has 16 or more open
     - ``top:random``, ``top:perf_tput_4k``
   * - Root pointer sets of a port (4)
     - ``c_fifth_root_set_refused``
     - ``top:ctx_many``
   * - AXI IDs (16)
     - ``c_axi_all_ids_busy``
     - ``top:random``, ``top:bcast_latency_addr``
   * - Walk contexts (16)
     - ``c_all_walkers_busy``
     - ``top:random``, ``top:bcast_latency_addr``
   * - Broadcast queue (8)
     - ``cg_bcast.cp_refused``
     - ``top:bcast_queue_full``
   * - Broadcast queue full while walks hold every walker
     - ``c_bcast_refused_sixteen_open``: a BCAST_CMD write refused while sixteen or more
       requests are open
     - ``top:bcast_stream_walkers``, ``full:bcast_stream_walkers``
   * - IOMMU queue (4)
     - ``c_iommu_refused_full``: a request refused with neither reset asserted and
       initialization over
     - ``top:iommu_queue``, ``top:iommu_stream``, ``full:iommu_queue``
   * - Requests of one page from several cores and access types
     - ``c_two_cores_one_page``, ``c_one_core_fetch_load_store_one_page``
     - ``top:merge``, ``full:svadu_merged_load_store``

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Case
     - Cover point
     - Tests that reach it
   * - Reset in mid-traffic
     - ``c_reset_with_requests_open``, ``c_reset_with_reads_outstanding``,
       ``c_reset_with_fence_open``
     - ``top:reset_traffic``, ``top:reset_fences``, ``full:reset_traffic``,
       ``full:reset_fences``
   * - A request in the first cycle after initialization
     - ``c_request_first_cycle_after_init``
     - ``top:reset_traffic``, ``full:reset_traffic``
   * - Reset with broadcast commands queued or running
     - ``c_reset_with_bcast_queued``: a reset while BCAST_ISSUED, as software last read
       it, is ahead of BCAST_COMPLETED
     - ``top:bcast_irq_reset``, ``top:bcast_queue_full``
   * - IOMMU reset alone with requests held
     - ``c_iommu_completion_suppressed``: ``i_iommu_rst_n`` falls while requests are
       accepted and not completed, ``c_iommu_refused_in_iommu_reset``
     - ``top:iommu_reset``, ``full:iommu_reset``
   * - A request on the IOMMU channel in the first cycle after each reset
     - ``c_iommu_request_first_cycle_after_init`` (block reset),
       ``c_iommu_request_first_cycle_after_iommu_reset``
     - ``top:iommu_reset``, ``full:iommu_reset``
   * - An APB access in the first cycle after reset
     - none, the test checks the cycle of each phase against the cycle in which the
       reset ends
     - ``top:apb_first_cycle``, ``full:apb_first_cycle``, ``unit:regs:first_cycle_after_reset``
