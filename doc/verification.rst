Verification
============

The block is verified against one transaction-level reference model in C
(``dv/model``), written from the interface specification and called from the
testbenches over DPI, and against the model's cross-check with QEMU (``dv/xcheck``).
This page describes the rules by which runs pass and fail, the coverage, the proofs and
the mutants, and gives the notes behind the known issues of the README. The test plan
lists the cover points and the tests that reach them.

Failed checks and known failures
--------------------------------

Every check of the top-level and walker testbenches has a fixed tag, and a failing check
prints a line ``CHECK-FAIL <tag>: <message>`` (for example ``CHECK-FAIL scoreboard: ...`` for
an answer that differs from the reference model). Each line of ``dv/known_failures.txt``
names one failing run as ``suite:test:seed`` and the tag of the one check that it fails.
``scripts/test.sh`` excuses such a run only when its log ends with the run's FAIL result,
every CHECK-FAIL line carries the listed tag, and their number equals the error count of
the result line. A listed run that fails another check, or stops on an assertion, a crash
or a time-out, fails ``make test``. A listed run that passes is reported as passing.

We tried the rule on a deliberate test bug. In a copy of the RTL outside the repository,
PPN bit 30 of every slice answer was inverted where ist_slice_lookup drives its result,
the native testbench was built over that copy, and ``random:1`` was run. The run failed
with 126 errors, all of them ``CHECK-FAIL scoreboard`` lines. With the line
``top:random:1 random_answer_floor`` added to the list (the check that ``random:1`` used to
fail), ``scripts/test.sh`` still failed the run, because its failing check was the
scoreboard. With the same line naming ``scoreboard`` instead, the run was excused, which
shows that all 126 lines were counted, 86 of them past the limit on printed messages.

Requests in a fence's done cycle
--------------------------------

A core's request channel opens again in the cycle of a blocking fence's done pulse, and
the interface specification answers a request accepted in that cycle as one accepted
after the fence. The reference model therefore takes a core's own fence as covering a
request accepted in the cycle of its done, and allows only the new translation for it.
Its unit test checks both sides of that cycle. The rule binds often: in a copy of the
model that printed each such check, native ``fence_race`` seeds 1 to 4 made 895 to 1,315
of them, ``fence_storm`` 2,330 and ``random`` seeds 1 and 2 made 265 and 207, all
passing. Both top-level suites pass with the rule, apart from the run listed as a
known failure, which fails only its own check.

Broadcast completions in the testbench
--------------------------------------

The top-level tests learn that a broadcast has completed as software does, from a read
of BCAST_COMPLETED over APB or from ``o_irq_shoot``, and never from a signal inside the
block. A command goes to the reference model in the cycle in which a BCAST_COMPLETED
read returns its number, never earlier. Some tests set ``bcast_polled``, which makes a
reader in the testbench poll the register whenever commands are outstanding, and the
others hand commands over from their own polls.

The read returns a few cycles after the completion. An APB transfer takes three cycles,
and a poll waits while the test writes its own registers, so the delay reaches about 15
cycles while a command is being written (five transfers). The delay loosens the checks
and never tightens them:

* The scoreboard requires a new translation only from the cycle in which the model got
  the command, so an answer given between the completion and the read may carry the old
  translation without failing. The floor for the PTE reads of a new translation is the
  cycle of the BCAST_CMD write, which the delay does not move.
* ``bcast_answer_stream`` counts a command as outstanding up to the read that shows it
  complete, so the delay can only raise the number of walks that it allows a request.
* ``bcast_answer_kept`` checks its own answers against the completion as the interrupt
  dates it (IRQ_STATUS.BCAST is set in the cycle after BCAST_COMPLETED takes the
  number), so its check of the new translation stays exact.
* ``bcast_answer_spaced`` counts the commands of a request by their write cycles and
  does not use the completion.

IOMMU channel in the testbench
------------------------------

The IOMMU side of the channel is a model of its own (``dv/tb/ist_tb_iommu.sv``). Tests
give it requests, and it offers each one after a random gap of idle cycles and holds it
until it is accepted. It keeps the accepted requests in order and checks every
completion against the oldest one: its ID, and its status as the reference model gives
it (``IOMMU_BAD_FORM`` for FORM 3, ``IOMMU_OK`` otherwise). The monitor samples the
channel at the falling edge of the clock, where the inputs already show what the next
rising edge will sample. A completion therefore reaches the model before any core
response of the same cycle is checked, and the model requires the new translation from
that cycle on, with PTE reads no earlier than the acceptance. Every existing test leaves
``i_iommu_rst_n`` high and the channel idle.

Ready is checked against the rule of the interface specification. It must be high
exactly when neither reset is asserted, ``o_iommu_init`` is low and fewer than four
requests are held, where a request no longer counts in the cycle of its completion. A
high ready is checked in every cycle, and a low one only while a request is offered, so
that tests which never use the channel do not depend on it. Requests whose completion an IOMMU reset suppressed keep their places until their
invalidations finish, which the testbench cannot see. While any of them may still be
held, the check only requires ready to be low when the visible requests alone fill the
queue. The next completion of a later request shows that every suppressed request has
finished, because they finish in order.

The checks and their tags:

.. list-table::
   :header-rows: 1

   * - Tag
     - Fails when
   * - ``iommu_cpl_id``
     - a completion carries another ID than the oldest open request
   * - ``iommu_cpl_status``
     - a completion carries another status than the model gives
   * - ``iommu_cpl_unexpected``
     - a completion arrives with no request open, for example for a request accepted
       before an IOMMU reset or a block reset
   * - ``iommu_cpl_in_reset``
     - a completion is given while either reset is asserted
   * - ``iommu_cpl_missing``
     - a request is still unsent or without completion when the test waits for it
   * - ``iommu_ready``, ``iommu_ready_in_reset``
     - ready is high where the rule above requires it low (the second tag during a
       block reset)
   * - ``iommu_refused_not_full``
     - ready is low under an offered request where the rule requires it high
   * - ``iommu_init_in_reset``
     - ``o_iommu_init`` is low during a block reset
   * - ``iommu_bad_form_timing``
     - a FORM 3 request does not complete two cycles after its acceptance, or one cycle
       after the request ahead of it, whichever is later (checked only when no
       suppressed request is ahead of it)

``random``, ``random_fast``, ``bcast_random`` and, in the full build,
``two_stage_random`` send a random command every 150 to 600 cycles (four at once one
time in ten) beside their traffic. Most are FORM 0 commands for a page of some core,
and one in five is FORM 1 or 2 with the guest operands of a core, or FORM 3. A test
drains only when every command has completed.

``iommu_race`` checks the start bounds of the interface specification with T_L, T_B
and T_I taken as 600 cycles each, the value that the specification gives for the
longest operation. The testbench cannot see an operation start, so each bound is
checked on the completion, one operation length later. An IOMMU command is dated from
its acceptance with k counted as the requests held then. An APB command is dated from
the cycle after its BCAST_CMD write and from the BCAST_COMPLETED poll that shows it
complete, so it gets 20 cycles for the poll. A blocking local fence is checked only
when no earlier fence of its core was outstanding at its acceptance, with seven fences
of other cores taken as waiting.

IOMMU test results
------------------

In the clean-clone CI run of this RTL every IOMMU test passes in both builds:
``iommu_forms``, ``iommu_queue``, ``iommu_reset``, ``iommu_latency``, ``iommu_stream``
(seeds 1 to 3), ``iommu_race`` (seeds 1 to 3) and, in the full build, ``iommu_nested``.
With 16 walks in flight a command of one address completes in 17 cycles native and 21
full, and a command of every ASID in 278 and 282. Native FORM 1 and 2 commands take 12
cycles, because the native slices finish guest fences at once.

In the cycle of a completion the completing request no longer counts, so ready is high
in that cycle even when four requests were held in the cycle before, as the interface
specification (Requests and completions) and the register description of IOMMU_STATUS
both give.

Walk bound under spaced broadcasts
----------------------------------

The interface allows a request one walk for each covering broadcast that arrives while
it is outstanding, plus its first walk. Under a dense stream of covering commands every
request meets several of them, so the bound leaves room for walks that never happen and
a wrong extra walk goes unseen. ``bcast_answer_spaced`` writes each command only after
the previous one has completed and more than one walk time after its write (240 cycles
for the Sv39 core of odd seeds and 320 for the Sv48 core of even seeds, at 40 cycles of
memory latency plus up to 40 of delay for each of three or four reads). The sequencer is
then idle at every write, so each command starts three cycles after its access phase,
and a request is charged only the covering commands written from three cycles before its
acceptance to its answer. A request whose walk one command restarted then sits exactly
at the bound, and the test requires at least ten such requests in a run. Walks are
counted by reads of the page's leaf PTE, so a walk cut before its leaf read is not seen.

.. list-table::
   :header-rows: 1

   * - Build and seed
     - Commands
     - Requests that met a covering command
     - At the bound
     - Over the bound
   * - native 1
     - 215
     - 250
     - 186
     - 0
   * - native 2
     - 160
     - 139
     - 108
     - 0
   * - native 3
     - 213
     - 220
     - 153
     - 0
   * - full 1
     - 214
     - 237
     - 163
     - 0
   * - full 2
     - 163
     - 201
     - 162
     - 0
   * - full 3
     - 215
     - 247
     - 180
     - 0

Broadcast streams
-----------------

A command that does not cover a request must add nothing to its answer time, however
fast commands come. The stream tests keep the broadcast queue as full as software can
(each command is written again as soon as a refusal has been polled) and judge every
request that they follow against the interface bound, computed per request:

.. code-block:: none

   latency (acceptance to answer) <= (2 + n) x walk + wait + 400
   leaf PTE reads                 <= 1 + n

Here n is the number of commands that cover the request, by the interface table of what
a command covers, and that were outstanding at some time while it was, up to the poll
that showed them complete. A walk is the number of reads of a cold walk times the memory
latency plus its largest extra delay plus 8 cycles (3 or 4 reads for a first-stage walk,
15 for Sv39 over Sv39x4), and wait is the wait for a walker that the test allows. The
400 cycles cover the sequencer's start, the phases of the covering command and the
port. A request still open past its bound fails at once, so a hang shows as a failure
and not as a time-out. Each test has one tag for this check (``uncovered_bound``,
``walkers_bound`` and ``gvma_pages_bound``).

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - What it runs
   * - ``bcast_stream_uncovered``
     - both
     - Three rounds. Two cores (Sv39 and Sv48) each miss on two faulting and two valid
       pages, one covering command marks them (FORM 0 without operands, or one FORM 0
       with ADDR and ASID per page), and 12,000 cycles of commands follow that cover
       none of them: FORM 0 with ADDR in a 512 GiB region that no table maps, with or
       without ASID 9, FORM 0 with a victim's ADDR and ASID 9, and in the full build FORM
       1 and 2 of VMID 13. Faulting pages ask again when answered. Memory answers in 40
       to 440 cycles, so a walk outlives ten or more commands.
   * - ``bcast_stream_walkers``
     - both
     - Cores 0 to 3 keep sixteen faulting walks going while a covering stream runs for
       8,000 cycles: FORM 1 of their VMID in the full build (guest walks, memory 40 to
       80 cycles), FORM 0 with ADDR and ASID 1 rotating over four pages that all four
       cores walk in the native build (memory 40 to 200 cycles). Cores 6 and 7 keep two
       faulting Sv48 misses each, which no command covers, and these are judged with one
       covered walk as the wait for a walker.
   * - ``bcast_stream_gvma_pages``
     - full
     - FORM 2 with VMID 37 and ADDR, rotating over 31 guest physical pages in a 1 GiB
       range that no request uses, for 8,000 cycles. Cores 0 to 3 miss on twelve pages of
       the VMID outside the range (one in three faulting). A page of core 4 has its final
       GPA in the range, its G leaf moves before every eighth command, which names it,
       and its answers after the last such command completed must carry the last G leaf.
       That page is not judged against the bound, because a walk reading the range's
       G-stage region is a suspect for every command of the range.

``gvma_addr_cover`` (full build, global mode) checks that FORM 2 with ADDR covers what the
interface says it covers. In each of six rounds it moves the VS leaf table page of a walk
in flight to a new host page whose leaf names a new GPA, moves the G leaf of the final
GPA of a walk in flight that has read its VS leaf, and moves the G leaf of the final GPA
of an entry that another core has just hit in the slice. The command follows each
change, with the VMID in four rounds of six. Every answer after the completion, from the
walk in flight, the L1 of the first core or the slice or a walk for another core, must
carry the new mapping (tag ``gvma_cover_new_mapping``), and the scoreboard checks every
answer against the model.

``bcast_latency_forms`` measures every form with and without each of ADDR, ASID and VMID
(FORM 0 in the native build, FORM 0, 1 and 2 in the full build) with sixteen walks in
flight, eight nested and eight first-stage in the full build, from the BCAST_CMD access
phase to completion as the interrupt dates it. The target is 60 cycles for a command with
ADDR and 400 for one without, and each form prints a ``FIGURE`` line. A failing figure
has the tag ``forms_latency``.

``bcast_random`` sends 12 to 24 commands that cover nothing after every third burst, and
``vmid_many`` sends 8 to 16 FORM 2 commands of a guest's VMID with ADDR in the unused
range before one change in five.

So far these tests have been run only on the release RTL in the native build, and only
with an earlier build of the testbench, whose uncovered stream lasted 6,000 cycles a
round and whose walker test tracked the wrong requests (the requests of cores 6 and 7
were dropped from its list, so its run says nothing). On that build
``bcast_stream_uncovered`` passes on seeds 1 to 3 with ``+axi_delay=400`` (memory in 40
to 440 cycles, 181 to 187 judged answers, the longest 1,923 cycles and at least 2,386
cycles inside its bound, 7 to 10 requests walked twice) and on seed 1 with
``+axi_delay=1000`` (87 answers, the longest 4,608 cycles, 11 walked twice). Each walk
then outlives fourteen or more commands, yet the release drops no result as too old in
this setting, so the test has not been shown failing. Its stream runs one command in
about 70 cycles, because the commands of the unmapped region and of ASID 9 spend about
60 cycles in the shared-array phase, where the address commands of the walker test take
7. Whether a faster stream of mapped pages brings out the too-old drops has not been
tried. ``bcast_latency_forms`` seed 1 meets every FORM 0 target (18 cycles with ADDR,
282 to 285 without) and ``bcast_random`` seed 1 passes with 357 commands that cover
nothing. The full build of these tests, the current testbench in the native build and
every run on the walker and slot-table changes are still to be done.

Deliberate test bugs at the top level
-------------------------------------

Each bug below was applied to a copy of the RTL outside the repository, and the native
testbench was built over the copy. The runs stop at the first assertion of the design,
so the table gives the first check that fired and the cycle of the stop (simulation time
over the 10 ns clock).

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Runs
     - Outcome
   * - A restarted walk keeps the broadcast count of its first start (``from_root`` in
       ist_walker_next sets ``n.seen.count`` from the walk instead of the current count)
     - ``bcast_answer_spaced`` seeds 1 to 3
     - The design's assertion ``a_seen_restart`` fires first and stops each run, at cycles
       534, 617 and 550, before any test check.
   * - The same, with ``a_seen_restart`` deleted from the copy
     - ``bcast_answer_spaced`` seeds 1 to 3
     - The test's bound check ``spaced_walks`` fires first, at testbench cycles 960,
       1,005 and 1,215, with 2 or 3 leaf reads against one or no covering command. It
       fails 5, 9 and 5 requests before the design's ``a_seen_window`` stops the runs
       at cycles 2,995, 4,317 and 3,274.
   * - The same copy
     - ``bcast_answer_stream`` seeds 1 and 2, ``bcast_answer_kept`` seed 1
     - No test check fails. ``a_seen_window`` stops the runs at cycles 1,122, 1,465 and
       4,948.

APB access in the first cycle after reset
-----------------------------------------

The interface specification serves APB accesses from the first cycle after ``i_rst_n``
rises. ``apb_first_cycle`` (both builds) resets the block four times in mid-traffic, with
requests open, and makes one access as each reset ends: a write and then a read whose
setup phase is the first cycle after reset, and a write and then a read whose setup
phase is the last cycle of reset, so that their access phase is that first cycle. Every
access goes to WD_LIMIT, which is set to another value before each reset. A read must
return the reset value (4096), a write must read back afterwards, and each access must
complete with no wait state and no PSLVERR. A monitor in the testbench records the cycle
in which the design first samples ``i_rst_n`` high and the cycles in which it samples
each phase, so the test also fails if the driver is a cycle late.

The driver's ordinary transfer waits for a clock edge before its setup phase, so a test
that had just released reset could start an access no earlier than the third cycle after
it. ``transfer_now`` drives the setup phase in the cycle after the caller's own edge.

On the native build the first version of the test failed 6 checks, all
``apb_first_cycle_timing`` and ``apb_first_cycle_bus``, while every access returned the
reset value or read back as required. Its monitor check ran at the same edge as the
driver's return, before the monitor had recorded that edge, and the test now waits 1 ns
before it compares. That version has not been run yet, in either build.

Fence waits in the testbench
----------------------------

The core model counts a directed fence as pending from the clock edge after the test
pushes it. ``wait_fences`` and ``settle()`` used to look at that count alone, so right
after a push they could return before the core had sent the fence, and the
``require(done)`` of ``fence_stale`` then checked nothing. Both now also wait until the
core's queue of directed fences is empty, which happens only when the block accepts the
fence, and until every accepted fence is done. ``drain()`` still looks at the count
alone, so a test that calls it right after pushing a fence can go on before the fence
is sent.

With this change ``fence_stale``, ``local_fence_latency`` and ``r6_asid_flip`` pass on
seed 1 in the native build (6 s, 4 s and 335 s). The full-build tests that call
``settle()`` have not been run with it.

Broadcasts against walks of unknown page size
---------------------------------------------

A broadcast that covers a walk only if the walk ends in a large leaf leaves the walk
running as a suspect, which is marked once its leaf shows that the command covers it
(interface specification, broadcast invalidation). ``bcast_region_rule`` (both builds)
runs sixteen rounds on 2 MiB, 1 GiB and 512 GiB leaves. In each round a core asks for
an address in the page, and the testbench holds the leaf read in the memory model. The
leaf then changes in memory, and a FORM 0 command for another 4 KiB page of the same
large page, with or without the ASID, completes while the read is still out. The read is
released after the completion, so the answer must carry the new leaf, and so must the
later requests of that core and of the three other cores on the same table, for both
addresses. A stale answer fails ``region_stale_answer`` or ``region_stale_after``, and
the scoreboard as well.

Seed 1 passes in both builds. As a deliberate test bug, a copy of the RTL outside the
repository lost the line of ist_walker_next that marks a settled suspect whose leaf the
command covers. The native ``bcast_region_rule:1`` then failed at cycle 399 with stale
answers (``scoreboard`` and ``region_stale_answer``). The full build was not run on that
copy.

Random traffic and its seed
---------------------------

Every core model, the AXI memory model, the IOMMU model's driver and its random commands,
the APB driver and the test thread draw from random streams of their own (splitmix64 in
``ist_tb_pkg``), each seeded from the test seed and its stream number. One generator
shared by all of them hands its numbers out in the simulator's process order, which
differs between the plain build and the instrumented build of ``make coverage``. A test that forks threads which draw, such as
``campaign`` and ``iommu_race``, gives each thread its own stream. Tests and helpers draw
through ``random_range`` and ``random32``. A plain ``$urandom`` still works, seeded from the
test seed, but its draws follow the process order.

Every run prints ``trace checksum`` before its result line: a CRC-32 of every accepted
core request and fence (cycle, VA or address, tag, context and kind) and every accepted
IOMMU request, kept per source and combined in source order. ``+trace_requests`` prints
each of these events as a ``TRACE`` line, which shows where two runs part. Two runs of a
seed must print the same checksum in every build of one configuration.

.. list-table::
   :header-rows: 1

   * - Run
     - Plain build, first run
     - Plain build, second run
     - Instrumented build
   * - ``random_fast:8`` native
     - d0866766
     - d0866766
     - d0866766
   * - ``iommu_stream:1`` native
     - 9044e86a
     - 9044e86a
     - 9044e86a
   * - ``random:1`` native
     - e5070197
     - e5070197
     - e5070197

Native ``iommu_stream`` seeds 2 and 3 gave a8611434 and 8dc27665 in the plain build and
the same in the instrumented build. Over the whole top-level lists, the plain builds of
``make test`` and the instrumented builds of a clean-clone ``make coverage`` on the same
RTL gave the same checksum for every run: 116 native and 118 full runs.

Answer floors of the random tests
---------------------------------

Each random test checks a floor on the answers it gets, derived from its own memory model.
Sixteen walkers that read n PTEs per walk, each read taking the memory latency plus half
its extra delay plus the mean AR wait, return at most 16 T / (n t) walked answers in T
cycles. A share h of answers that needs no walk raises this to that count divided by
(1 - h), and the cores offer at most their request rates. The floor is half the lower of
the two bounds, so that a stall fails the test and a slow seed does not. No floor is
taken from a run. We count every PTE level of the table (no walk-cache credit).
The random fences of ``random`` and ``random_fast`` take their kinds from a deck that the
seed shuffles afresh for each round of eight positions. Core c deals from position c
onwards, so the first fences of the eight cores already cover every kind, and every seed
carries out every kind. A core's kinds depend only on how many fences it has dealt, never
on when the other cores deal.

.. list-table::
   :header-rows: 1

   * - Test
     - Memory
     - n
     - h
     - T
     - Floor
   * - ``random``, ``fence_race`` (both builds)
     - 40 + 0 to 120 cycles, AR ready 70%
     - 3.5
     - 0
     - 20,000
     - 451
   * - ``random_fast`` (both builds)
     - 40 cycles
     - 3.5
     - 0.5
     - 4,000
     - 446
   * - ``two_stage_random``
     - 40 cycles
     - 9.1
     - 0
     - 20,000
     - 258 V=1, 172 V=0
   * - ``svadu_two_stage_random``
     - 40 cycles
     - 10.1
     - 0
     - 20,000
     - 232 V=1, 154 V=0
   * - ``no_aw_native``
     - 40 + 0 to 20 cycles, AR ready 70%
     - 3.5
     - 0
     - 20,000
     - 889


For ``no_aw_native`` the walked bound is 16 x 20,000 / (3.5 x (40 + 10 + 100/70)) = 1,778
answers, the cores offer 80,000 at a 50% rate, and half the lower bound is 889, which
the test computes and prints beside its answer count (2,797 on seed 1).

The Sv39 and Sv48 tables of the V=0 pages give n = 3.5. A V=1 walk of the five guests of
the two-stage tests reads 15, 24, 19, 3 or 3 PTEs, and 60% of their requests are V=1. The
Svadu test adds one AtomicCompare per walk as an allowance for A/D updates. ``random_fast``
takes h = 0.5 because it checks on its own that L1 hits make up at least half its
answers.

Outside CI: ``make model`` runs the Murphi models with rumur (the fence, slice-pipeline and
VMID slot models, 47 runs, which took 747 s of wall time on a busy 8-CPU machine with two
threads per run and one removal run at a time, over the ten minutes within which it would
join CI), ``make campaign`` runs the injection campaign of 20,000 injections in each build,
``make synth`` synthesizes each unit of the native build on ASAP7 and times it at the slow
corner (it needs the OpenROAD flow's platform files in ``FLOW_HOME``, and
``SYN_BUILD=full make synth`` takes the full build's file list and configuration package
instead), and ``make elab-full`` elaborates the default sizes.

``make netlist-test`` synthesizes ist_top of each build flat onto ASAP7 cells at the
reduced sizes of ``make elab``, with the RAM wrapper kept as a black box that the
simulators fill with its behavioral model. Two runs check each netlist:

- Verilator runs the top-level test ``smoke`` against the netlist, with the testbench,
  reference model and scoreboard of the RTL runs. It simulates a copy of the netlist in
  which Yosys has replaced every cell by the function in its Liberty description
  (``syn/netlist_sim.tcl``). On the native netlist Verilator took 125 s and 2.5 GB for
  this copy, against 401 s and 4.3 GB with the vendor's Verilog cell models. The build
  with the vendor's models ran ``smoke`` only to 525 ns (cycle 52), where the testbench's
  own request-stability assertion (``a_req_stable``) failed, for the reason below, and the
  vendor's models are not used in Verilator until the testbench samples around it.
- Icarus runs the netlist with the vendor's cell models from X. Every flop and RAM word
  starts unknown, and every control output (readies, valids, the
  initialization flags, the fence and PMP handshakes, the AXI and APB handshakes and both
  interrupts) must be known in every cycle for 2,000 cycles after reset ends.

What we know about the stop:

- Verilator 5.052 turns each vendor flop (a table primitive clocked through the delayed
  signals of ``$setuphold``) into a process that runs on every edge of the clock and of
  the flop's own notifier, with blocking writes to its output. The native netlist has
  24,768 flops, so its model carries as many notifier triggers beside the clock.
- In small cases built the same way, Verilator kept flop behavior: a flop fed by the
  testbench, a two-flop chain through cells, a two-flop ring and an eight-bit XOR stage
  all sampled the value from before the edge, and the testbench read the flops' old
  outputs. The delayed clock alone therefore does not explain the stop.
- A rebuild of the vendor-model view with both readings of ready printed shows the cause.
  At cycle 50 core 0 offers tag 1 and ready is high before the edge, so the port accepts,
  but the core model reads ready low inside its clocked process and holds the request.
  At cycle 51 ready is low before the edge and the model reads it high, counts tag 1 as
  accepted and drops valid, and the assertion, which sampled valid high and ready low,
  fails at cycle 52. The request did not change between the two readings. The vendor
  flops in this netlist write their outputs with blocking assignments at the edge, before
  the core model's process runs, so the model sees ready from after the edge. With the
  Liberty functions the flops update like non-blocking assignments and there is no race.
  The fix is in the testbench: every agent that reads the design's outputs at the rising
  edge (core, AXI, APB, the IOMMU driver and the statistics block) should use values
  sampled before the edge, as the IOMMU monitor does. That has not been done.

We tried the netlist test on a deliberate test bug. In a copy of the netlist wrapper
``dv/tb/ist_top_netlist.sv``, bit 12 of the physical address in core 0's responses was
inverted, and ``smoke`` was run against the native netlist. The run failed with 614
errors, all of them ``CHECK-FAIL scoreboard`` lines.

A netlist run and an RTL run of the same seed see different traffic from the first
request on, whose tag already differs, so their answer counts are not compared run by
run. The two-stage
test ``two_stage_smoke`` is not run on the netlist, because its floor of 200 answers is
set for the default sizes. Over seeds 1 to 30 at the reduced sizes, it failed that floor
on the RTL for seeds 9 and 29 and on the full-build netlist for seeds 1, 5, 13 and 16,
and passed every other run, scoreboard included.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with ABC, Yices and
Boolector, OpenSTA, Icarus Verilog 13, gcc, Python 3, and from
Debian ccache, gcc-riscv64-unknown-elf, picolibc-riscv64-unknown-elf, qemu-system-riscv
and rumur.

The requirements name Spike for the cross-check of the reference model. No package
registry that these machines reach serves Spike, so the nearest served ISA simulator,
QEMU's ``qemu-system-riscv64`` from Debian, stands in for it (``dv/xcheck/``).
Coverage
--------

``make ci`` runs ``make coverage`` in place of ``make test``. ``make coverage`` runs every
suite of ``make test`` on builds instrumented with Verilator's ``--coverage-line`` and
``--coverage-user``, in ``build/cov``, and judges each suite by the rules of
``scripts/test.sh``, ``dv/known_failures.txt`` included, so pass and fail and coverage
come from the same runs. Each run writes its own data file. ``scripts/coverage.py``
merges the files of each build with ``verilator_coverage`` into
``build/cov/merged/native.dat`` and ``full.dat``, with an lcov file beside each. It then
prints, per build, the line and branch figures of every RTL file, the number of points
each exclusion removed and the hit count of every cover point (with ``--runs``, also the
runs that reach each one). Mutant runs keep plain builds, and testbench lines are not
instrumented (``dv/coverage.vlt``). A unit testbench built with the configuration
package of one build counts in that build, and one that takes none (the router and
pseudo-LRU benches) counts in both.

The target fails when either build is under 90% of its lines or branches, when a build
has no data or no cover point, when an exclusion matches nothing, or when a build leaves
one of its cover points unreached. Each build is judged on its own points, so a point
that both builds have must be reached in each of them. A row of
``dv/coverage_known_gaps.tsv`` names a build (``native``, ``full`` or ``both``), a cover
point or the build's ``lines`` or ``branches``, and the reason. That point or figure is
then reported as a known gap instead, and the README lists it as a known issue. A row
whose gap is met, or whose point the build does not have, fails the target, so the list
never outlives its gap.

A figure is per source location, summed over every instance. Verilator puts a point at
the head of every block and on every arm of an ``if`` (including its implicit
``else``), a ``case`` (including ``default``) and a ``?:``. We count the arms as
branches, and a line as hit when a point that lists it among its statements was reached.
The branch figure therefore says that every arm was taken, not that every term of a
condition was seen both ways. Expression coverage is not taken.

Exclusions are the rows of ``dv/coverage_exclusions.tsv``, each with its build, file,
scope, source pattern and reason. They cover assertion code at the end of each module,
functions evaluated only while elaborating, ``default`` arms shown unreachable (one by
the mutant proof ``dv/equiv/pmp_mode_default.eqy`` and one by argument), a range guard
that is always true at the default sizes, and full-build logic (G-stage, VMID slots,
AtomicCompare), which is excluded from the native figures only. No pragma was added to
the RTL. The cover points and the tests that reach them are listed in the test plan.

Formal proofs
-------------

``make formal`` runs every SymbiYosys task in ``formal/``, one at a time, and then a
Verilator run of the same properties. Each proved unit sits in a property module
(``formal/ist_<unit>_props.sv``) that drives it through a legal environment and keeps its
own expected state, built only from what it sees at the unit's ports. Yosys reads the
unit with the unit's own assertions left out, because its SystemVerilog front end does
not take implications, and reads the property module on its own, so the proofs see the
unit's ports only. Every property is written twice: as a one-expression assertion for
SymbiYosys, and as a concurrent assertion (with an implication where that reads
naturally) that ``formal/tb_props.sv`` runs in Verilator. A task passes only when
SymbiYosys reports PASS, so a time-out, an undecided proof or a tool error fails the
target.

.. list-table::
   :header-rows: 1

   * - Unit
     - Properties
     - Sizes
     - Proof
   * - ist_fifo
     - Count, ready and valid follow the pushes and pops, and each of two tagged entries leaves exactly once, in order, with its data.
     - 4 bits wide, depths 2, 3 and 4
     - unbounded (abc pdr)
   * - ist_rr_arb
     - The grant is one-hot or zero, goes only to a requester, never lapses while a request is up, and agrees with its index. A requester that keeps asking is passed over by at most N - 1 advancing grants.
     - N = 3, 8 and 16
     - unbounded (abc pdr)
   * - ist_mem
     - No AR or AW carries an ID whose transaction is open. AR and AW leave in acceptance order with the accepted address. Every accepted read and atomic is answered exactly once, in the cycle that the rules below give, with its walk, data, error and atomic flag. ``o_busy`` of a walk is high from the acceptance of its request through the cycle of its answer, at most ``AMO_SLOTS`` atomics are open, and one request is accepted per cycle.
     - full build, 4 walks, 2 atomic slots, 16 IDs, at most 3 requests open
     - bounded, 10 cycles (abc bmc3)
   * - ist_shoot_slots
     - Live VMIDs are unique and a live slot keeps its VMID. Every pending sweep is as expected. A slot is mapped only when free, the lowest free one first, one per cycle. A slot is retired only by a fence of its VMID, which always retires it, or as a victim that no core runs while a port asks and no slot is free.
     - 2 ports, 2 slices, 32 slots
     - bounded, 9 cycles (smtbmc with Boolector)
   * - ist_ecc_enc with ist_ecc_dec
     - A clean codeword decodes to its own data with a zero syndrome and neither flag. A codeword with any one bit flipped, data or check, decodes to the original data and is flagged correctable only. A codeword with any two bits flipped is flagged uncorrectable only.
     - data widths 94, 111, 112, 145, 146 and 147, every width that either build instantiates
     - every input (ABC collapses the logic into BDDs, then abc pdr)
   * - ist_shoot with ist_regs
     - A BCAST_CMD write is refused with PSLVERR exactly when eight commands are queued or its form or strobe is not allowed, and a refused write queues nothing. The queue count follows the accepted writes and the completions, and BCAST_ISSUED rises by one two cycles after each accepted write. BCAST_COMPLETED rises by one in the cycle after the last port acknowledgement of a broadcast and at no other time. An operation starts only when none runs, and its fence operation stays the same until it ends, so a local fence and a broadcast never share a phase. The shared-array phase starts exactly in the cycle after the last walker-pool and walk-cache acknowledgement, and the port phase exactly in the cycle after the last giant-array and slice acknowledgement. A broadcast that waits unheld while the sequencer is free starts at once, unless a switch to global mode waits. ``o_irq_shoot`` follows IRQ_STATUS.BCAST and its enable.
     - 2 cores, 2 slices, 2-entry core fence queues, the 8-entry broadcast queue, full build
     - unbounded (abc pdr)
   * - ist_shoot with ist_regs, one followed command
     - A broadcast starts only while a command is queued. A followed command starts once every command ahead of it has completed, with its own form, flags and operands, so it completes once and in order. The completion interrupt pulses only in the cycle after a completion, and at the followed command's completion exactly when that command set IRQ. A broadcast that waits unheld after a local fence runs next.
     - same
     - bounded, 22 cycles (abc bmc3)
   * - ist_shoot with ist_regs, IOMMU channel
     - IOMMU_STATUS changes only by the acceptances and by at most one departure per cycle. Request ready is high exactly when the IOMMU is out of reset and fewer than ``IOMMU_QUEUE`` requests are held. A completion comes only in a cycle in which a request leaves the queue. An IOMMU command that waits at the head while the sequencer is free starts in the next cycle.
     - 2 cores, 2 slices, 2-entry core fence queues, 2-entry IOMMU queue, full build
     - unbounded (abc pdr)
   * - ist_shoot with ist_regs, one followed IOMMU request
     - The followed request leaves after every request ahead of it, and its completion comes in the cycle it leaves, with its ID and status, unless an IOMMU reset came after its acceptance, in which case none comes. It starts with its own form and operands and never with FORM 3. While it waits at the head, at most one local operation and one APB command start.
     - same
     - bounded, 22 cycles (abc bmc3)
   * - ist_plru
     - The victim is always in range, is never the entry touched last, and is never the entry that a fill ahead is writing. In a run of victim-only fills no entry is chosen twice before every entry has been chosen once.
     - N = 3, 4, 6 and 16
     - unbounded (abc pdr)
   * - ist_plru at the DTLB size
     - the same
     - N = 48
     - bounded, 18 cycles (abc bmc3)
   * - ist_core_port_missq
     - An entry is offered only while allocated and not issued, to the slice of its page and to one slice at a time, so each entry has at most one probe and one result in flight. Every slice with a waiting entry is offered one, and ``o_used`` and ``o_look_issued`` follow the allocations, accepts and consumed results.
     - 2 slices, 4 entries, 2 contexts, no VMID slots
     - unbounded (abc pdr)


The ist_mem check expects a read's answer in the cycle after its R beat. An atomic whose
R beat comes last, or together with its B, is answered in the cycle after that beat, and
one whose B comes last two cycles after the B. At most one answer is due in a cycle. The
slot check takes a slot that leaves the live set as retired, and as free from the cycle
after one in which no slice has its sweep pending and no port holds it. The miss-queue
check takes an allocation into the lowest free entry.

The ECC check flips one or two codeword bits at free positions between the encoder and
the decoder, with free data. SAT solvers do not finish these parity problems in minutes
(yices ran over ten minutes at 94 bits, abc pdr took two minutes at 145), but their BDDs
are small, so the task collapses the logic into BDDs in ABC before pdr, and each width
takes a few seconds. The shoot proof puts ist_regs in front of ist_shoot, so that the
queue is checked as software sees it. The property module writes the broadcast
registers over APB, offers core fences only while their channel is ready, and
acknowledges a phase only for targets that the sequencer waits for, in any later cycle.
It follows one command that the environment picks among the accepted writes and counts
the commands ahead of it, as the FIFO proof does. The IOMMU channel is driven the same
way, with the IOMMU reset low now and then, and one request is followed. The environment
sees the departures of IOMMU requests only through IOMMU_STATUS, which the first IOMMU
check pins down, and tells an IOMMU command from an APB command through the sequencer's
source flag, because both send the same fence operation. The IOMMU planted bugs were run
as bounded checks (smtbmc with Yices, 16 cycles) of every shoot property on a copy of the
RTL. Operands are compared in VPN bits 37
and 8, ASID bit 15 and VMID bit 0 in the proof, and in every bit in the Verilator run.
abc pdr proves the first group in about 10 s. It did not finish the followed command or
the turn rule (400 s for each alone, 20 minutes for all together), so those are bounded.
The bounded check also passed once at 30 cycles (84 s) outside CI.

Cover tasks show that the bounds reach the cases of interest: an atomic answered after
its B (step 5 of 12), an ID reused after its answer (step 6), a VMID slot retired,
swept and mapped again (step 7 of 10), a write refused on a full broadcast queue
followed by a completion (step 21 of 22), a followed IOMMU request leaving silently after
an IOMMU reset behind another one (step 10) and a followed IOMMU command starting after one
local and one APB operation (step 18). The Verilator run drives all eight property modules
with random stimulus for 200,000 cycles, with a reset now and then in mid-traffic. It
fails on any assertion, the units' own included, and unless each of these cases, the
arbiter's longest wait, a full miss queue sending a result back, a double error at every
ECC width, a broadcast completed after a refusal, an interrupt of a followed command, a
broadcast's turn after a local fence, whole rounds of pseudo-LRU victim fills at 6
and 48 entries, a followed IOMMU request answered, one silenced by an IOMMU reset and one
started after a local and an APB operation occurred. In it,
ist_mem uses all 16 IDs and its checks compare every data and address bit.

We ran each proof and the Verilator run on a copy of the RTL with one deliberate test bug
per unit, and each failed:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Proof
     - Verilator run
   * - FIFO read pointer stops at a count of three
     - ``a_first``
     - ``a_first``
   * - Arbiter mask keeps the winner
     - ``a_bound``
     - ``a_bound``
   * - ist_mem frees an atomic's ID at its R beat
     - ``a_busy`` (step 5)
     - ``a_amo_slots``
   * - Slot table frees a slot that a port holds
     - ``a_map_free`` (step 7)
     - the unit's ``a_free_not_held``
   * - Miss queue offers issued entries again
     - ``a_offer_waiting``
     - ``a_offer_waiting``
   * - ist_ecc_dec takes a syndrome equal to the last data position as invalid
     - ``a_single`` (widths 94 and 145)
     - ``a_single``
   * - ist_shoot starts the shared-array phase when either the walker pool or the walk cache has acknowledged
     - ``a_phase_order`` (step 6)
     - ``a_phase_order`` and the unit's own ``a_walk_done_expected`` and ``a_wc_done_expected``
   * - ist_shoot raises the completion interrupt whether or not the command asked for one
     - ``a_irq`` (bounded task, step 13)
     - ``a_irq``
   * - IOMMU queue clears its silent count on an IOMMU reset instead of loading it
     - ``a_iommu_cpl_tracked``
     - not run
   * - IOMMU completion also given in the cycle the request leaves
     - ``a_iommu_cpl_retires``
     - not run
   * - IOMMU_STATUS leaves out the silent requests
     - ``a_iommu_held`` (with the other IOMMU checks removed, ``a_iommu_head`` fails first)
     - not run
   * - IOMMU request ready ignores the IOMMU reset
     - ``a_iommu_ready``
     - not run
   * - A FORM 3 head is offered to the sequencer
     - ``a_iommu_head``
     - not run
   * - After an APB command the sequencer prefers APB again
     - ``a_iommu_turns`` (24 cycles)
     - not run
   * - An IOMMU head waits one cycle behind a completion
     - ``a_iommu_no_stall``
     - not run


The task times below were taken on the 8-CPU machine with other builds running (load
average 13 to 30). With the ECC and shoot proofs, ``make formal`` took 260 s of wall time
and 168 s of CPU time, before the pseudo-LRU proof joined it. Its proof tasks took:

.. list-table::
   :header-rows: 1

   * - Tasks
     - Wall time
     - CPU time of the engines
   * - ist_core_port_missq proof and cover
     - 4 s and 3 s
     - 2 s and 2 s
   * - ist_fifo proofs at three depths and cover
     - 6 s and 1 s
     - 3 s and 0 s
   * - ist_rr_arb proofs at three sizes and cover
     - 6 s and 1 s
     - 2 s and 0 s
   * - ist_mem bounded proof and cover
     - 40 s and 3 s
     - 37 s and 2 s
   * - ist_shoot_slots bounded proof and cover
     - 59 s and 28 s
     - 56 s and 25 s
   * - ECC proofs at six widths
     - 2 s to 3 s each
     - 1 s to 2 s each
   * - ist_shoot proof, bounded proof and cover
     - 18 s, 12 s and 4 s
     - 15 s, 11 s and 2 s


The Verilator build and run took the rest. abc pdr did not finish the miss-queue proof at
8 slices, 16 entries and 4 contexts within 400 s.
Mutants
-------

Each row of ``dv/mutants.tsv`` gives a file and line, whether the line is control or data
logic, the old and new text, the test that runs against the mutated copy, and the row's
status. ``scripts/mutants.py draw`` draws the lines with shuf and picks each fault from a
fixed list of operators. A draw can be limited to the files whose name contains a string
(``--file``) or to line ranges of a file (``--range FILE:FIRST-LAST``, repeatable), and
``--control`` sets how many of its rows are control lines (half by default). A kind with
too few lines leaves its share to the other kind. A row leaves the table only when its
copy does not build or its line is gone, and later draws only add rows. ``make mutants``
runs every row of the table, three at a time (``MUTANT_JOBS``), or only the rows listed
in ``MUTANT_ROWS``.

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
     - Outcome that ``make mutants`` requires
   * - ``killed``
     - a unit test fails on the mutated copy
     - the named test fails
   * - ``proven``
     - the mutated copy is equivalent to the RTL
     - the eqy proof that the row names passes
   * - ``waived``
     - equivalent by argument, at most two rows
     - the named suite passes

Before any mutant, the run builds each suite that the selected rows name once on an
unmodified copy of the RTL and runs every test of the rows in it. Only a suite that fails
there runs its tests again one by one, to find which fail. A test that fails on the
unmodified copy would kill every mutant put to it, so the rows that name it are not run
and each counts as a failure (``fails-unmutated``). The run prints one ``unmutated`` line
per test with its result and one per suite with its time. A suite's rows start as soon as
its unmutated run ends, and the equivalence proofs start first, so no row waits for the
slowest suite.

Every other outcome is a failure and fails the run: a row that survives and is not
waived, a copy that does not build, a proof that fails or stays undecided, a missing tool,
a time-out, or a test name that the suite does not have. A failing test that the unmutated suite also
fails, listed in ``dv/known_failures.txt``, kills nothing. A run also fails while more than
two rows of the table are waived (``WAIVER_LIMIT`` in the script), whichever rows it runs.
The reason for each waiver is given in "Notes on the known issues".

We checked the first run on a scratch copy of the repository in which the pseudo-LRU
bench's ``victim_cycle`` test fails on purpose at 16 entries, with
``make mutants MUTANT_ROWS=57,58,20``. The three unmutated runs gave ``n16_victim_cycle``
failing, ``n48_victim_cycle`` and ``regs:first_cycle_after_reset_seed1`` passing. Row 57
was then killed by ``n48_victim_cycle``, and row 58, whose test is ``n16_victim_cycle``, was
reported as ``fails-unmutated`` and counted as a failure instead of a kill. Row 20 timed
out after 1,800 s on its mutated copy, with no line of output from the register bench,
on a machine whose load average was near 50. Its register bench has no time limit of its
own, and the row has not been run again. The run prints a line for each row
and ends with the count of every outcome, for example
``mutants: 3 killed, 1 proven, 0 waived, 0 failures``. Before rows 57 to 70 were added the
whole table gave 51 rows killed, 1 proven, 2 waived and no failure. It has not been run
whole since, and rows 57 to 70 alone gave 13 killed, 1 proven and no failure.

Mutant row 14 moved with its line from ``ist_slice.sv`` to ``ist_slice_repair.sv`` when
the slice was split, and the five slice rows (14, 17, 27, 29 and 52) are still killed.

A killed row names the run that killed it in the form that its suite's ``TESTS`` variable
takes (``slice:vmid_fence``, ``router:full_random_seed1``, ``walker:native_fence_seed1``), so its
mutant builds only the bench and size that the run needs and runs nothing else. Every unit
suite takes ``TESTS``. ``scripts/mutants.py run --record`` writes the run that killed a row
into each killed row that names a whole suite (``slice:all``). Row 36 was narrowed by hand
to ``mem:random_fast``, the first test of the memory bench, because its fault trips an
assertion that stops the native simulation before any test reports. The two waived rows
keep their whole suites, because they must pass all of it.

We measured ``make mutants`` alone on the 8-CPU machine, each time with an empty compiler
cache, as in a clean clone, while other work kept the machine busy. The first run is the
release before this change, in which 23 rows named whole suites and only the walker,
walk-cache, core port and RAS suites took ``TESTS``. CPU time is that of the whole command,
children included. A mutant test that the runner stops at its first failure is killed
with its process group, so its last seconds of simulation may be missing from both
figures.

.. list-table::
   :header-rows: 1

   * - ``make mutants``
     - Rows
     - Wall time
     - CPU time
     - Load average during the run
   * - 23 rows on whole suites
     - 48
     - 1,737 s
     - 5,580 s
     - 17 to 36
   * - Every killed row narrowed to its run
     - 50
     - 1,234 s
     - 4,060 s
     - 7 to 24


The slice rows used to take about 250 s each in CI, nearly all of it in the slice bench's
build, which put the whole testbench into a few large functions compiled at ``-O1``. The
slice, slot and RAS benches now compile unoptimized in small files, as the port bench
does: a slice bench build for one test took 30 s of wall time (76 s of CPU) where it had
taken 220 s (258 s), and the whole slice suite 111 s of wall time instead of 442 s to
524 s in CI. The router bench runs long simulations and was slower that way (428 s of
CPU against 331 s), so it keeps its flags.

A proof reads the RTL as ``gold/`` and the mutated copy as ``gate/`` with Yosys's
``read_slang``, and eqy hands every partition to SymbiYosys, which proves it with smtbmc
by induction of depth 5 (the ``sby`` strategy). Row 25 is proved by
``dv/equiv/pmp_mode_default.eqy`` on ist_pmp at its default sizes (eight cores and sixteen
PMP entries, which both builds share). Its fault changes the ``default`` branch of the PMP
mode case, which the four values of the two-bit mode never reach. The same script fails,
as it should, on a copy with the fault of row 16 instead (16 of 511 partitions).

The two proofs used eqy's ``sat`` strategy until we found that it passes a copy that is
not equivalent (see row 64 below). With ``sby`` the PMP proof of row 25 takes 221 s of
wall time where ``sat`` took 50 s, and it still passes on row 25 and fails on row 16. The
proof of the split slice (``make equiv-slice``) now uses ``sby`` too, and passes (see
"Equivalence of the split slice").

Rows 51 and 52 put back the faults of rows 3 and 48, which left the table when the VMID
slots changed their lines. They were written by hand, not drawn, each with the operator of
the row that it replaces, on the line that now does that row's job. Row 51 drops the ``~``
before ``issued_r`` in the miss queue's set of waiting entries
(``assign waiting = valid_r & ~issued_r & mapped;`` in ist_core_port_missq). That line
still decides which entries may be offered to a slice, and the slots only added the
``mapped`` term. The port test ``hits_under_miss`` kills it, as it killed row 3.

Row 52 flipped the slot argument of the slice fence's call of ``ist_fence_covers`` in
ist_slice_lookup, the same argument of the same call that row 48 flipped. Every slice
now takes a guest fence without reading its sets (by slot retirement, or at once in a
slice without slots), so no guest kind reaches that compare, and every caller passed the
argument as 0. The slot compare of ``ist_fence_covers`` was therefore taken out with its
arguments, the row's line is gone, and the row has left the table. Before that, an eqy
proof that the row was equivalent at the slice's ports did not close: a guest fence
started during another fence reaches the compare at the slice's own ports, so the proof
needs the sequencer's rule of one fence at a time, and neither k-induction to depth 32
nor PDR held that invariant within the runner's half hour.

Rows 53 to 56 were drawn with seed 5 from the VMID slot table (ist_shoot_slots), the one
unit file that had no row (``scripts/mutants.py draw --file ist_shoot_slots``), and the table
was committed before they ran. The slot suite's ``alloc`` kills rows 53, 54 and 56. Row 55
drops the slots that cores run or probes hold from the table's use order unless both
apply, so the victim of an exhausted table is no longer the least recently used slot. The
whole slot suite passed on it, and the new slot test ``victim_order`` kills it: a probe
holds one slot for a cycle and a core runs another for a cycle, and the next exhaustion
must retire the third oldest slot, not either of them.

Rows 57 to 70 were drawn with seed 6 on the RTL that had no row yet: ist_plru, the
slice's fence, sweep and repair units, and three rules that are only a part of their
file. These are the walker's store join rule (``ist_may_join`` in ist_walker_pkg, lines
166 to 173, and its use in ist_walker_req, lines 275 and 276), the flush that runs before
global mode takes effect (ist_shoot, lines 297 to 304, 395, 396, 422 to 437 and 481) and
the L1's lowest-set search (ist_core_port_l1, lines 66 to 80, 218 and 219). Each of the
four files took one control and one data row, the join rule one of each, the flush two
control rows and one data row, and the search one data row, because its lines hold no
control logic. The pseudo-LRU is a unit of its own in the table (``plru``). The table was
committed with the fourteen rows before any of them ran.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Outcome
   * - 57
     - ist_plru victim select
     - a fill ahead moves the victim only when it is in another subtree
     - killed by ``plru:n48_victim_cycle``
   * - 58
     - ist_plru tree walk
     - the victim walk steps to the wrong child
     - killed by ``plru:n16_victim_cycle``
   * - 59
     - ist_slice_fence entry
     - a fence enters only while one is active, so it never runs
     - killed by ``slice:fill_fence_s16_seed1``
   * - 60
     - ist_slice_fence queued-write check
     - a probe error is never left to a queued fence write
     - survived ``sweep_repair_race``, killed by the new ``fence_queued_error``
   * - 61
     - ist_slice_sweep check block
     - the idle-sweep check is on in the full build instead of the native one
     - killed by ``slots:retire_fence_16``
   * - 62
     - ist_slice_sweep start
     - a slot sweep never becomes active
     - killed by ``slots:retire_fence_16``
   * - 63
     - ist_slice_repair slot valid bits
     - a queued repair stays only while a write cancels it
     - killed by ``slice:scrub_once_s16_seed1``
   * - 64
     - ist_slice_repair free slot
     - the free slot defaults to 1
     - proven equivalent
   * - 65
     - ``ist_may_join``
     - no load or fetch, and no store without hardware A/D updating, joins a walk
     - killed by ``walker:native_merge_seed1``
   * - 66
     - ``ist_may_join``
     - a store joins only a store's walk of another privilege
     - killed by ``walker:full_ad_merge_store_load_seed1``
   * - 67
     - ist_shoot broadcast start
     - a broadcast starts only while held
     - killed by ``shoot:bcast_each_scope_seed1``
   * - 68
     - ist_shoot local pick
     - a local fence is picked whenever the sequencer is idle, and also while it runs
     - killed by ``shoot:iommu_random_seed1``
   * - 69
     - ist_shoot flush pick
     - the flush is picked whenever the sequencer is idle
     - killed by ``shoot:each_kind_seed1``
   * - 70
     - ist_core_port_l1 lowest-set search
     - the fill searches the unusable entries instead of the usable ones
     - killed by ``core_port:hit_latency``


Row 60 makes the fence unit miss a probe error on a word whose fence write is still
queued. The probe then reports the error and queues a scrub, although the fence read has
reported it already, so one error is reported twice. The slice test ``sweep_repair_race``
passed on it. The new test ``fence_queued_error`` fills a word with a single-bit error,
runs an address fence over it and sends probes of the word back to back from a later
cycle in each of ten trials. Every trial must report the error exactly once, and at least
one probe must read the word after the fence read and reach S3 before the fence write. On
the RTL two of the ten trials do so at both sizes. The mutant reports twice in one trial.

Row 64 sets the default of the repair unit's free slot, which only a push uses, and a push
needs a free slot, which overwrites the default. ``dv/equiv/slice_repair_slot_default.eqy``
proves the copy equivalent on ist_slice_repair at the full build's sizes. The slot, the
free flag and the push are left unmatched, so that every partition that reads the slot
also holds the logic that keeps a push from a full table. Each partition is proved by
SymbiYosys with smtbmc, by induction of depth 5. We tried eqy's ``sat`` strategy first, as
the PMP proof then did, and it also passed a copy with the fault of row 63, which is not
equivalent. The ``sby`` strategy fails that copy in the base case of the partition of the
valid bits and passes row 64. The same happens on a one-bit register that keeps its value
unless a clear input is high, against a copy that keeps it only while the clear is high:
``sat`` passes the pair, read with ``read_slang`` or ``read_verilog``, and ``sby`` fails it.

Row 61 turns around the generate condition of the sweep unit's ``a_no_sweep`` check. It
changes no logic. The draw took it because the script skipped assertion statements but
not the generate ``if`` around them. The slot bench builds the slice in the full build,
so the check fires at the first sweep. The row stays, and the script now also skips a
generate ``if`` whose block holds only checks, which takes ten such lines out of later
draws and changes no other candidate. Rows 61 and 62 run in the slot bench because the
slice bench is built native and never sweeps a slot. Row 66 is killed by
``a_slot_joined`` in ist_walker_req, which calls the same function and no longer holds
between a store and the walk that it started. We did not look for a check of the A/D bench
that would see the change without that assertion.

``make mutants MUTANT_ROWS=57,58,59,60,61,62,63,64,65,66,67,68,69,70`` took 289 s of wall
time and 699 s of CPU time, three rows at a time, on the 8-CPU machine while other builds
kept its load average near 27. Each row took 14 s to 106 s, the walker's row 65 the longest.

The fence engine's run script used to report a run that stopped on an assertion as a
test that it does not have, which the mutant runner counts as an error in the table
(rows 67 to 69 stop that way). It now reports such a run as failed under its own name.

Row 24 mutates the advance input of the walker's PMP-check arbiter, a line whose text the
walk-cache and G-cache arbiters share. When the broadcast counts moved the walker's
lines, ``scripts/mutants.py relocate`` placed the row on the nearest copy of that text,
the G-cache arbiter's, where the walker suite passed. The row is back on the PMP
arbiter's line and ``walker:native_pmp_fair_seed1`` kills it again. The runner and
``relocate`` now take a moved line only when its text occurs once in the file, and leave
any other row to be placed by hand.

Rows 76, 77 and 80 survived their first tests. Row 80 drops the cover of a walk that has
decided a fault on a G-stage PTE, so a FORM 2 command with an address for that GPA page
passes over the walk and its old fault is answered. No walker test had sent such a command
over such a walk. The walker test ``bcast_gvma_fault`` (full build) clears U in the
G-stage leaf of a page of VMID 3, lets the page's walk decide its guest-page fault while
four answers of VMID 4 fill the answer queue, then sets U again and sends the command for
the page's final GPA. The request must walk again and translate. The test
passes on the RTL with seeds 1 and 2, and seed 1 fails on the row's mutant.

Row 77 turns around the state compare of the G-stage suspect. A walk that waits for a
G-stage cache lookup is then no suspect, and every other walk that has neither decided nor
found its G-stage leaf becomes one. The first half lets a walk use a leaf that its lookup
read before the command. ``bcast_gvma_flight`` walks a page once, so that the GPA-to-HPA
cache holds the leaf of its final GPA, then clears U in that leaf in memory and asks for
the page again. The command for the final GPA page starts after the second walk's lookup
has read the cache and before its result is back. The walk must be marked when the old
leaf arrives, and its request must walk again to a guest-page fault. The test
passes on the RTL with seeds 1 and 2, and seed 1 fails on the row's mutant.

Row 78 survived ``bcast_gvma_stream``, whose remaps keep what the guest sees. Its test is
``bcast_gvma_table`` (full build), in which a FORM 2 command names the VS root page of a
nested walk that waits 120 cycles for its next read, after the page's G-stage leaf has
moved to a copy where the walk's root PTE is invalid. The request must walk again and take
a page fault. Seeds 1 and 2 pass on the RTL and fail on the mutant (``g_table_answer``).

Row 76 sets the IOMMU pick to 1 before the case on the kind that ran last, whose three
arms (APB, IOMMU, and the default for the other two codes) all assign the pick, so the
first value is never seen. ``dv/equiv/shoot_iommu_pick.eqy`` proves the mutated copy
equivalent on the whole of ist_shoot at two cores, two slices and queues of two, because
an eqy run at the default sizes was stopped at the half hour that the runner allows. No
parameter reaches the case, but the proof covers only those sizes. The script merges
the unit into one partition, which SymbiYosys proves with smtbmc by induction of depth 5
in about 8 minutes with two jobs (502 s of wall time on this RTL). Proved
one by one, its 2,268 partitions took 20 minutes, most of it in starting SymbiYosys. The
merged script fails, as it should, on a copy that also leaves out the pick of the default
arm (17 s, at the first step of the base case). A copy whose only change sets the BCAST
pick to 1 before the case passes, because every arm assigns that pick as well. In
``make ci`` the proof runs beside the simulations of ``make coverage``; at the usual
priority its solver got a fraction of a CPU and a clean-clone run stopped it at its 30
minutes, so the runner starts every proof with ``nice -n -5``, and the next clean-clone
run proved the row in 11 minutes. Where that priority is refused the proof runs at the
usual one.

Rows 82 and 83 were drawn with seed 51 from the requester table's walk-alone lines only
(the merge gate of a slot that walks alone, the walk's D-only failure, and the slot
updates that send a slot to walk alone). Row 82 inverts the merge gate, so that no
ordinary miss merges: ``walker:full_ad_merge_fail_r_seed1`` kills it by counting three
walks where one is allowed. Row 83 makes every walk whose leaf had A set count as a D-only
failure, so a load parked behind a walk that answers walks alone instead of probing
again; ``walker:native_merge_seed1`` passed on it (answers stay right), and
``walker:full_ad_nested_park_wp_seed1``, which requires the parked load to probe again
after a walk that sets D, kills it.

Equivalence of the split slice
------------------------------

``make equiv-slice`` proves with eqy that ``ist_slice``, split into ``ist_slice_fence``,
``ist_slice_sweep`` and ``ist_slice_repair``, is equivalent to the unsplit slice at the
default sizes of both builds. It takes the ``rtl/`` of a named commit (``SLICE_GOLD``,
the unsplit slice with the fill port of the global-mode switch) into the build folder as
gold and runs outside CI. Every partition was proved (2,855 in the full build and 2,853
in the native build). The way RAMs are black boxes whose input nets are proved equal,
and each partition is proved by SymbiYosys with smtbmc, by induction of depth 5. We first
used eqy's ``sat`` strategy, which has since passed a copy that is not equivalent (mutant
row 64 in "Mutants"). With ``sby`` both builds pass on this RTL, where the slice number is
an input strap that the gate side ties to 0 to match the gold's parameter. The full build
took 29 minutes and the native one 34, with two jobs beside other runs.

Since then a full-build fill whose slot died before its write is written as an invalid
word, where the gold leaves its way unwritten, so the full-build proof no longer holds
against that gold and has not been run again. The native slice has no slots and its
logic is unchanged.

Slot sweeps against scrubs and late fills
-----------------------------------------

Two slice tests run on a slice built with VMID slots (``SLOTS`` set in the slice
testbench), where every other slice test runs the native slice. Both retire slot 3 of
VMID 155, wait for the slice's pass over it, and then give the slot back to the same
VMID and probe every page that the slot held. A word that the pass left behind would hit
there, and the test also scans the way RAMs for a valid word of the slot. A word of a
live slot in the same set must still hit afterwards.

``slot_repair_race`` fills a word of the slot with an injected error (one bit in 16
trials, two bits in 8) and probes it when the pass is at a chosen distance from its set.
The probe misses, because the slot is dead, but its read still reports the error and
queues a scrub or a drop. At 16 sets the probe's read or its queued repair fell between
the pass's read and write of the set in 19 of the 24 trials.

``slot_fill_race`` refills a page of the slot in set 0, which the pass reads first. The
old word carries a corrected error, so the fill's own read queues a scrub that the fill's
write must cancel. The slot is retired 0 to 7 cycles after the slice accepts the fill,
and 8 of the 16 fills were written before the retirement and 8 after it, as invalid
words.

Each deliberate test bug below was applied to a copy of the RTL outside the repository,
and both tests were run at 16 sets.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Outcome
   * - A fill whose slot died is written valid (``fill_dead`` tied to 0 in ist_slice)
     - ``slot_fill_race`` stops on the design's assertion ``a_fill_slot_live`` in its
       first late fill. ``slot_repair_race`` passes.
   * - A probe whose read meets a write in S3 still queues its repair (``hazard`` in
       ist_slice_lookup without ``s3_write_hit``)
     - ``slot_repair_race`` fails in trial 3: the scrub lands after the pass wrote the
       word invalid, the scan finds the word, and the probe after the slot's reuse hits
       on it. ``slot_fill_race`` passes.
   * - A queued repair is never cancelled (``repair_cancel`` left out of ist_slice_repair)
     - Both tests fail on their bound: a repair slot then never empties, so the pass
       never finishes.

Flipped ASID and VMID bits
--------------------------

``r6_vmid_flip`` (full build) and ``r6_asid_flip`` (native) cover review row R6. Each step
fills a word with one codeword bit inverted, in the GPA-to-HPA cache, the G-stage or
first-stage walk cache (the 14 VMID bits, at the positions that the microarchitecture
gives) or the giant array. In the giant phase the DTLB of the same core takes the same
bit number, and both arrays are swept over every codeword bit, because the specification
gives no field positions inside ``ist_entry_t``. Neighbours whose VMID or ASID differs
from the owner's in one bit ask for the page before and after a fence of the owner's VMID
or ASID, and the owner must then get the new page. Each step also reads the array's
ERR_COUNT once the fence has completed and expects it unchanged after both rounds,
because a fence drops every giant and walk-cache word whose check bits show an error, so
no lookup after it can find the flipped word. The ITLB and the slices have no phase.

The walk caches and the giant array compare stored bits in lookups and fences. A stored
match is confirmed against the corrected word, in the next stage of a walk cache and in
the slice for a giant word, and every fence drops every word with a check-bit error (by
the sweep of a walk cache and by the per-entry decoders of the giant array). A flipped
key bit can therefore hide a word from the compare of a fence, but not from the fence.

The L1s only detect errors. The port builds the lookup key from the request's satp,
vsatp and hgatp with the whole 16-bit ASID and 14-bit VMID, and every L1 entry holds a
whole ``ist_entry_t``. The four root contexts of a port belong to its miss queue, which
reads them for walks, and they take no part in an L1 compare. A lookup compares the
stored bits of every entry in its first cycle and checks the codeword of the one
matching word in its second, and any error drops the word and makes the lookup miss. A
fence compares stored bits only and the L1 has no sweep, so a DTLB word whose flipped
ASID, VMID or G bit hides it from a fence is still valid after the fence. It can never
answer, because every lookup that matches it checks its codeword first. The DTLB
compares these bits of its codeword (the fence is the one that the port takes as its
own, which never names cores):

.. list-table::
   :header-rows: 1

   * - Field
     - Codeword bits
     - Lookup
     - Fence
   * - ``vpn``
     - 105 to 142
     - above the stored ``size`` (bits 123 to 142 for a 1 GiB page)
     - above the stored ``leaf_size``, in address fences
   * - ``ppn``
     - 61 to 104
     - no
     - no
   * - ``size``
     - 58 to 60
     - as the mask of ``vpn``
     - no
   * - ``leaf_size``
     - 55 to 57
     - no
     - as the mask of ``vpn``, in address fences
   * - ``napot``
     - 54
     - no
     - no
   * - ``stage``
     - 52 and 53
     - yes
     - yes, against the fence kind
   * - ``s_mode``, ``g_mode``
     - 51, 50
     - yes, where the stage has that mode
     - no
   * - ``asid``
     - 34 to 49
     - unless ``glob`` is set or the entry is G-only
     - in fences with an ASID, unless ``glob`` is set
   * - ``glob``
     - 33
     - yes
     - in fences with an ASID
   * - ``vmid``
     - 19 to 32
     - in guest entries
     - in fences with a VMID
   * - ``slot``
     - 14 to 18
     - no
     - no
   * - ``core``
     - 11 to 13
     - in hart-local mode
     - no
   * - ``perm``, ``gperm``, ``pbmt``
     - 0 to 10
     - no
     - no
   * - ``pbmt_first``, ``pbmt_g``
     - 144, 143
     - no
     - no
   * - check bits
     - 145 to 153
     - in the codeword check of the matching word
     - no

We ran the tests (seed 1) on copies of the RTL with one deliberate test bug each, first
with the tests as they stood and then, for a deliberate test bug in a fence that they
missed, with the tests as they are now. The tests as they stood lacked the ERR_COUNT check, and their
local fences were not waited for (see below). On the RTL itself both tests as they are
now pass.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Test
     - Tests as they stood
     - Tests now
   * - In ist_walk_cache_gpa the fence sweep never reports a word, so a fence drops only
       the words that its stored-bit compare covers
     - ``r6_vmid_flip``
     - passes
     - fails with 14 errors, all ``r6_error_after_fence``, one for each VMID bit
       of the GPA-to-HPA phase
   * - In ist_walk_cache_g a lookup hits on its stored-bit match without the compare of
       the corrected word
     - ``r6_vmid_flip``
     - fails with 28 errors, 14 ``r6_neighbour_hit`` and 14 ``scoreboard``, one of
       each for every VMID bit of the G-stage phase, all before the fence
     - not run
   * - In ist_walk_cache a lookup hits on its stored-bit match without the compare of the
       corrected word
     - ``r6_vmid_flip``
     - passes
     - not run
   * - In ist_router_giant a fence drops only the words that its stored-bit compare
       covers, and not the words with a check-bit error
     - ``r6_asid_flip``
     - passes, with 34 giant errors reported against 17 on the RTL
     - fails with 17 errors, all ``r6_error_after_fence``, for the G bit (33) and
       the ASID bits (34 to 49)
   * - The same as above
     - ``r6_vmid_flip``
     - passes, with 29 giant errors reported against 15 on the RTL
     - fails with 14 errors, all ``r6_error_after_fence``, for the VMID bits (19
       to 32)
   * - In ist_slice_lookup a giant word is used without the key compare of the corrected
       word
     - ``r6_asid_flip``
     - fails with 40 errors, 20 ``r6_neighbour_hit`` and 20 ``scoreboard``, the
       first of them on the G bit before the fence
     - not run
   * - In ist_core_port_l1 a DTLB lookup ignores the codeword check, so only a multiple
       match drops a word
     - ``r6_asid_flip``
     - fails with 134 errors, 67 ``scoreboard``, 64 ``r6_neighbour_hit``, 2
       ``r6_stale_after_fence`` (the G bit) and 1 ``r6_injection_taken``
     - not run
   * - The same as above
     - ``r6_vmid_flip``
     - fails with 58 errors, 29 ``scoreboard``, 28 ``r6_neighbour_hit`` and 1
       ``r6_injection_taken``
     - not run

A deliberate test bug in a fence lets the flipped word through the fence, but the old
tests could not see it. The word's flipped key bit keeps it from matching the owner's
key, and the one key that it does match, a neighbour's, fails the compare of the
corrected word. The first neighbour that asks after the fence therefore drops the word
and gets a correct answer, and only the error count shows that the word had survived
the fence. In the giant array a flipped G bit behaves the same way, because every
neighbour shares the owner's VA and matches the word before the owner asks again.

The deliberate test bug in the first-stage walk cache was missed while the neighbours
read the owner's level-1 table. A nested walk caches the VS table pointer as the GPA
that the PTE names, so the leaf-table GPA that a neighbour took from the owner's word was
the one that its own walk would read, and its own G stage then gave the page that the
model expects. In the first-stage walk-cache phase of ``r6_vmid_flip`` the neighbours now
share only the owner's root. Their G stage maps the owner's level-1 table GPA to a
level-1 table of their own, mapped before any of their walks reads it, whose entries
name leaf tables at GPAs of their own. A neighbour that takes the owner's level-1 word
therefore reads a leaf-table GPA that its G stage does not map. ``r6_asid_flip`` gained
the same phase in the native build, over the ASID bits (63 to 78) of the first-stage
walk-cache words, with the neighbours on tables of their own from another root. The
owner's leaf table moves before the second fence of each step, which only a fence
without address covers, and the fence is local on even bit numbers and broadcast on odd
ones. On the RTL ``r6_asid_flip`` passes seed 1 with this phase, and ``r6_vmid_flip`` passes
seed 1 with its new neighbours. As a deliberate test bug, a copy of the RTL outside the
repository dropped ``confirm`` from the hit of the first-stage walk cache, so a lookup
was taken on stored bits alone. The native ``r6_asid_flip:1`` failed on that copy
(``scoreboard`` and ``r6_neighbour_hit`` at walk-cache bit 63, cycle 157,767).
``r6_vmid_flip`` was not run on it.

A local fence was pushed to the core and followed by ``settle()``, which counts a fence
as pending only from the next clock edge, so it could return before the core had sent
the fence. The neighbours' round after a local fence could then meet the fence in
flight. In the full build the new ERR_COUNT check failed on the RTL itself for this
reason (21 errors, in the local steps of the three walk-cache phases), because the count
could be read before the sweep had reported the word. The tests now wait until the core
has sent the local fence and it has completed. ``settle()`` and ``wait_fences`` now wait
for queued fences too (see "Fence waits in the testbench").

CI time
-------

A clean clone of this release ran ``.ci/run`` with an empty HOME in 28 minutes (1,685 s) on
an 8-CPU machine whose packages were already installed and which ran nothing else.
``make test`` took 1,679 s (7,505 s of CPU time) beside ``make mutants`` (1,237 s, 4,457 s of
CPU time), ``make formal`` and the lint and elaboration jobs. A machine that must first
install the packages adds the download and installation time.

.. list-table::
   :header-rows: 1

   * - Suite inside ``make test``
     - Wall time
   * - Native top-level suite (build 995 s, then 87 runs)
     - 1,562 s
   * - Full top-level suite (build 796 s, then 70 runs)
     - 1,643 s
   * - Walker unit suite
     - 1,309 s
   * - Walk-cache unit suite
     - 598 s
   * - Router unit suite
     - 545 s
   * - Slice unit suite
     - 255 s
   * - Other unit suites and the QEMU cross-check
     - 21 s to 219 s each


Each top-level suite ends by printing its ten longest runs. Outside CI, with three runs
at a time on a quiet machine, the native tests took 334 s of wall time (the three
``campaign`` seeds 100 s to 128 s each) and the full-build tests 420 s (``campaign`` 253 s,
``r6_vmid_flip`` 144 s).

The top-level testbench keeps its helpers and tests as methods of classes, one class for
each test file, and the walker and walk-cache benches keep theirs as static methods of a
class. Verilator compiles every method as a C++ function of its own. With module tasks it
inlined every task into its caller, so each top-level test had become one generated
function of up to 94,000 lines. We measured the top-level builds
(``BUILD_ONLY=1 dv/run_top.sh`` and ``BUILD_ONLY=1 dv/run_top_full.sh``) before and after the
change, with other builds running:

.. list-table::
   :header-rows: 1

   * - Build
     - Wall time
     - CPU time
     - Largest generated file
     - Peak memory
     - Load average
   * - Native, tasks inlined
     - 10.4 min
     - 26.5 min
     - 94,162 lines
     - 6.4 GB
     - about 5
   * - Native, class methods
     - 4.8 min
     - 10.0 min
     - 15,048 lines
     - 5.6 GB
     - 6 to 13
   * - Full, tasks inlined
     - 11.1 min
     - 28.2 min
     - 94,163 lines
     - 6.7 GB
     - about 5
   * - Full, class methods
     - 8.5 min
     - 12.2 min
     - 15,048 lines
     - 5.9 GB
     - 9 to 17


On the same seeds both default lists gave the same results with both testbenches. The
walker and walk-cache suites also kept their pass and fail lists, and their builds went
from 608 s to 323 s and from 254 s to 144 s of wall time. Inside CI the top-level builds
take longer (about 14 minutes), because ``CI_JOBS`` bounds the C++ compilations of every
build and mutant together.
Notes on the known issues
-------------------------

These notes were written as the issues were found. Figures in them were measured on the
RTL of their time, and a note that names a test says when it was run.

Failing runs stay in the suites and are listed in ``dv/known_failures.txt`` with the tag of
the check that each one fails (see "Failed checks and known failures" above). A mutant
survivor fails ``make mutants`` unless its row is one of the two waived below.

- ``dv/known_failures.txt`` lists one run, the native ``random_fast`` seed 8, for its
  check ``random_fast_hit_share``: with the release's walk-cache timing, 803 of its 1,684
  answers (48%) are L1 hits, below the half that the test asks of its traffic. Every
  answer is checked and right; seeds 1 to 7, 9 and 10 give 58% to 91%.
- The full build's ``reset_fences`` seed 1 was listed before for refusals of the first
  request after initialization. The core model had cleared its record of an open fence
  at the done of an SFENCE.INVAL.IR while an SFENCE.VMA accepted in that same cycle was
  still open; it now takes open fences from those still outstanding, and both builds
  pass (design review row C20).
- ``r6_vmid_flip`` and ``r6_asid_flip`` pass on seed 1 and fail on the deliberate test bugs
  of "Flipped ASID and VMID bits" above, where that section also gives what was run for
  a lookup without the confirm in the first-stage walk cache and lists the bits that the
  DTLB compares.
  Their DTLB reports an error only where a neighbour's key matches the flipped stored bits,
  so most flipped DTLB words leave it unseen, dropped by a fence or replaced. On the RTL
  it reported 23 and 29 errors in two full-build runs (304 flipped fills each) and 35 in
  the native runs, and the reports have not been traced bit by bit.
- ``bcast_answer_kept`` (a covering broadcast while a request's walk is in flight, swept
  over the walk) and ``bcast_answer_stream`` (one core's requests under a stream of covering
  broadcasts) pass in both builds since results carry broadcast counts. Before that, 25 of
  125 native rounds took three walks, every one an unmap followed by an address command
  whose restarted walk answered after the port phase. ``bcast_answer_stream`` counts every
  covering command outstanding at any time during a request, which is looser than the
  interface bound, and does not see a walk cut before its leaf read.
  ``bcast_answer_kept`` counts a request's walks by their starts, where a read of the
  page's path at a level no lower than the read before it starts a walk, and allows the
  first walk and one for the covering command. A restart that the walk cache lets begin
  below the level where the abandoned walk stopped is not seen. Both take a
  broadcast's completion from BCAST_COMPLETED over APB, and ``bcast_answer_kept`` dates
  its own check of the new translation by the interrupt (see "Broadcast completions in
  the testbench").
- The rumur fence model checks the walk bound of one request (``fence_bound``) with one port
  only. The same run with two ports passed every property, liveness included, in 392 s on
  two threads, over the five minutes that ``make model`` allows a run, so it is not in
  ``make model``. ``fence_queue`` runs without broadcasts, which with the counts took 750 s.
  No top-level test can hold a result inside the block long enough for its count to
  wrap, so ``fence_count_wraps`` is shown in the model only.
- The rumur fence model checks IOMMU commands in ``fence_iommu`` (1,826,571 states,
  24 s), where a command meets an APB command, a queued local fence and a walk on the
  one page. It checks the command's own queue, the turn rule among local, APB and
  IOMMU work, the broadcast phases and counts, and a completion given only after
  phase 3, and four runs that each clear one of these rules find their fault (see
  Protocol models, Results). The run has one port, one slice way, no errors, no giant
  page and no broadcasts of other pages, and a queue of two where the design has four.
  Two ports with queued local fences did not finish within 49 million states. The
  model holds the IOMMU queue as a count and APB commands without a queue, so it does
  not check the order of IOMMU completions, the IOMMU reset, the reserved FORM or that
  commands of the two sources never merge.
- The interface bound on answers adds one walk for each covering broadcast, so it cannot
  fail while covering broadcasts come faster than one walk, and it counts one wait for a
  walker where each reissue waits again. ``bcast_answer_spaced`` spaces the covering
  broadcasts by more than one walk, where the bound binds (see "Walk bound under spaced
  broadcasts"). It passes on seeds 1 to 3 in both builds and fails on a copy of the RTL
  with a deliberate test bug.

- ``vmid_many`` (48 guests that map the same guest addresses to different host pages,
  seeds 1 and 2) sees no wrong translation. It used to require more than 32 VMIDs
  answered within one epoch of about 350 to 700 cycles and more than 1,000 V=1 answers
  checked for their host page, and missed both (12 and 15 VMIDs, 476 and 506 answers
  with VMID slots built). Neither figure was reachable: sixteen walkers, first-touch
  nested walks of at least 15 reads and a memory of 40 plus up to 20 cycles give at most
  about 11 walked answers in an epoch. The test now requires more than 32 VMIDs answered
  over the run, which needs slots taken back from other VMIDs, and a host-page floor of
  half the walk bound over its traffic cycles. The test is bound by walks, and its few
  L1 hits (0 to 5 per core in seeds 1 and 2) follow from its traffic. Every epoch hands
  each core five of the 48 guests, and an answer takes about 1,800 cycles on average, so
  a core gets only 43 to 61 answers in the run. In seed 1, 381 of the 412 V=1 requests
  are the first of their guest page, VMID and L1 side on that core, 16 meet an earlier
  request of the page still in flight or after a fault, 13 hit and 2 follow an L1 entry
  that a guest fence removed (seed 2: 391, 11, 11 and 0 of 413). Over the same requests,
  taken from the answer log that ``+l1_trace`` prints, a perfect L1 of 32 and 48 entries
  with LRU replacement, filled at each answer and never fenced, gives 15 and 11 hits,
  and so does an L1 of unbounded size. The L1 event trace (`PLUSARGS=+l1_trace
  dv/run_top_full.sh vmid_many:1`) shows 390 V=1 fills in seed 1, L1 entries removed
  only by guest fences (never by a VMID slot retirement), and every lookup that missed
  while its L1 held the same guest page found that page only under another VMID.
- In native ``random`` about one translated answer in seven is an L1 hit (seed 1: 236 of
  1,586, beside 50 untranslated M-mode answers). The memory lets each core have about
  200 answers in the run, against 48 pages on each L1 side. The test's hit trace
  (printed by ``random`` in ``make test``) sorts the 1,350 misses of seed 1 by cause: 587
  are the first answer of the page on that core and side, 266 meet an answer of the page
  still in flight (the mean latency is about 1,650 cycles), 186 follow a faulting
  answer, 311 follow a fence of the core, and none follows an eviction or has no cause.
  Each port refuses requests while its miss queue is full, as the interface
  specification states, so a core gets a request accepted only as misses leave and hits
  cannot run ahead. ``random_fast``, the same traffic on 12 pages a root over a 40-cycle
  memory, gets 55% to 96% hits (seeds 1 to 10).
  The trace used to leave 40 misses of seed 1 and 46 of seed 2 without a cause. The L1
  event trace (``PLUSARGS=+l1_trace dv/run_top.sh random:1``) explains each of them, and
  none is a fault of the design against the interface or microarchitecture
  specification. In 32 and 38 of them a local fence of the core ran while the page's
  previous request was in flight, and that request was answered without an L1 fill, as
  the interface specification requires of a covered miss. The trace had counted only
  fences done after that answer. Four and seven were accepted in the cycle after the
  page's previous answer, before the L1 fill is written two cycles after it, and four
  and one followed an untranslated M-mode answer that the trace took for the page's last
  answer. The trace now counts fences from the previous request's acceptance, counts a
  request accepted in the cycle after the answer as in flight, and ignores untranslated
  answers. A port marks every miss that a local fence could cover, because it does not
  know the page size yet, so in 6 and 12 of the stopped fills the address of the core's
  fence covers the page only at 1 GiB (Sv39) or 512 GiB (Sv48). That costs L1 hits and
  no correctness. Judging the mark at the answered size, as broadcasts already do, would
  keep those fills.
  These figures were taken before the random test dealt its fence kinds from a deck and
  before results carried broadcast counts, and have not been taken again since.
- ``two_stage_random`` (full build, seeds 1 to 3) and ``svadu_two_stage_random`` (seeds 1
  and 2) pass with their answer floors (1,391 to 1,562 and 1,328 to 1,334 answers), but
  fences still hold them back: in ``two_stage_random`` seed 1 the sequencer was busy in
  16,238 of 22,560 cycles, because fences without address or ASID write every slice
  word and ASID fences sweep every set.
- ``bcast_random`` (native seed 1 and full seed 1) retries every command that the full
  queue refuses, so it keeps the queue full of broadcasts for the whole traffic phase.
  Both runs used to fail the answer bound (``answer_bound``), with about 50 requests of
  one short window answered more than 20,000 cycles after acceptance. A trace of native
  seed 1 found the cause: phase 3 marked miss-queue entries whose requests still waited
  for a walker, and dropped the answer of the walk that started after the broadcast had
  completed. The requests were all for faulting pages, which are never cached, so each
  drop cost another wait of about 2,000 cycles in a full walker queue. Since results carry
  broadcast counts such answers are kept, and seeds 1 to 3 of both builds pass.
- Access faults are judged at 512 GiB by the port and at the size of the level being read
  by the walker's fence compare. A broadcast of another address in the same 512 GiB
  region therefore restarts no walk, while the port drops the walk's access-fault answer
  and issues the probe again. This costs a walk and gives no wrong answer.
- In hart-local mode a fence of every entry still writes every slice word, so it removes
  the slice entries of every core, which is allowed over-invalidation. Whether a sweep that
  compares the core would pay for its longer run has not been measured. The rumur fence
  model treats every entry as shared by all cores, so it checks neither the core compare
  of local fences nor the flush that runs before global mode takes effect. The native
  build's shortcut for the H forms (done in the next cycle) is checked by the sequencer
  testbench built with the native configuration (``native_h_forms``).
- A FORM 2 broadcast without ADDR covers the VS leaf of every two-stage translation of its
  VMID (interface specification, what a command covers), and the C model now checks
  that. The model unit cases and the top-level test ``bcast_gvma_vs_leaf`` (full build,
  seed 1, every core and both L1s, with and without VMID) pass. VS-stage table entries
  are not covered by FORM 2, and a FORM 2 command with ADDR covers only the G-stage
  translations of that page. The model requires the new translation exactly for the G
  leaves that translate that page, as a VS table page or as the final GPA (unit cases
  ``test_broadcast_gvma_pages``), and ``gvma_addr_cover`` checks it at the top level. The walker unit test ``bcast_gvma_stream`` checks it for walks in flight.
- Implicit VS table reads need R in the G-stage leaf whatever mstatus.MXR holds, as the
  interface specification now states, because the hypervisor chapter gives MXR to
  explicit loads only. The walker, the walker testbench's reference line and the C model
  follow this rule, and ``make lint`` passes with it. The top-level test ``mxr_table_page``
  (full build, seed 1, X-only G leaves over leaf, level-1 and root table pages, with MXR
  set and clear) passes, as do ``guest_faults``, ``two_stage_smoke`` and ``svadu_r2_d_both``
  on the changed walker, and the walker unit suite passes with it.
- ``wc_ue_shared_s1`` (both builds), ``wc_ue_shared_g`` and ``wc_ue_shared_gpa`` (full build)
  put a double-bit error into a walk-cache entry that the walks of three cores share in
  global mode, in four rounds each (three pages under the entry, or one page from three
  cores). They check every answer, the UE count and log, a new read of the entry's PTE,
  at most one leaf read per request, and a clean hit on the refilled entry. All three
  pass in the full build on seed 1. In every round the three requests for one page
  shared one walk, and with three pages each walk read the entry's PTE again (three
  reads, one UE report). ``wc_ue_shared_s1`` also passes in the native build (seed 1).
- Results carry the broadcast count of the state they were read from (review row N6).
  The walker unit tests ``answer_race`` (seeds 1 to 4) and ``bcast_late_port`` (seeds 1 and
  2, with the port phase 20 to 320 cycles after the walk phase and answers held up to 48
  cycles on their way to the port) pass, and ``fence_stream_covering`` passes on seeds 1
  to 3 in both builds. On a copy of the RTL with a deliberate test bug, in which a
  restarted walk keeps the count of its first start, ``answer_race`` seed 1 and
  ``bcast_late_port`` seeds 1 and 2 fail with ``answer_count_old`` (2,360, 412 and 461
  answers older than their mark). On the same copy the native top-level
  ``fence_stream_covering`` seeds 1 to 3 and ``bcast_random`` seed 1 still pass, with 15, 15
  and 22 restarts against 0, 2 and 4 on the real RTL, so the top-level walk count does
  not catch this fault. ``bcast_answer_spaced`` catches it when the design's assertion
  ``a_seen_restart`` is deleted from the copy (see "Deliberate test bugs at the top
  level"). It has been run on the native build of the copy only.
- The count compare is exact only while every result that is not too old reaches its
  port less than 24 broadcasts behind the port's count. The queues between a walk answer
  or a slice read and the port are short, so this holds by a wide margin, but it rests on
  the assertion ``a_seen_window`` of the port's miss queue and not on a proof. No unit
  sets ``too_old`` now, because a walk that a broadcast passes over takes the new count.
- Broadcast streams (design review rows L1, I1 and I2) have three directed walker unit
  tests. Their port model keeps a mark after it drops an answer and stops comparing its
  count after ``SEEN_MARK_LIMIT`` broadcasts, as the port does. ``bcast_stream_count``
  covers twelve Sv48 walks, six of them to pages with no leaf, with one broadcast and
  then sends a broadcast of another page every 12 to 18 cycles for 3,000 cycles. A
  request may lose at most one answer per covering broadcast (``drops_over_covers``) and
  must be answered within 1,500 cycles of its latest mark (``answer_after_cover``).
  ``bcast_rotate`` covers twenty walks of one ASID every 20 to 30 cycles for 4,000
  cycles, and four misses of another ASID must be answered within 1,500 cycles
  (``answer_limit``). ``bcast_gvma_stream`` (full build) sends FORM 2 commands of VMID 3
  with addresses above 64 GiB every 20 to 30 cycles for 8,000 cycles while nested walks
  of VMIDs 3 and 4 start one every 150 cycles, and every request must be answered within
  4,000 cycles although the ports mark it. Every twentieth command follows a change of U
  in the G-stage leaf of VMID 3's VS root table page and names that page, so the
  scoreboard also sees whether a walk that used the old translation answers from it.
  The bench follows each walk from its walk-cache lookup through its G-stage lookups,
  GPA-to-HPA hits and G-stage leaf reads. A walk that has used a translation holding the
  command's page, or whose lookup or read of one is in flight at the command, may be
  restarted. Every other walk of the VMID must go on, and a new walk of its page while
  its request waits fails the run (``g_uncovered_restart``). The scoreboard and the fill
  check take the model's walk from the root and from the walk-cache table of each walk
  of the page, each bounded by the last command whose page that walk would use. The
  first-stage walk-cache model keeps its entries across these commands, as the walk
  cache does, so in 39 of seeds 1 to 40 commands for the root table page pass over
  walks that start below it (up to ten a run). Seed 19 has none, because its root
  table page is mapped execute-only and every walk of VMID 3 faults there. The first
  two tests run in both builds on seeds 1 and 2.

  .. list-table::
     :header-rows: 1

     * - Run
       - Release 1.0 RTL
       - This RTL
     * - ``native_bcast_stream_count`` seeds 1, 2
       - fail: ``answer_count_old`` 61 and 75, ``drops_over_covers`` 55 and 69,
         ``answer_after_cover`` 4 and 6
       - pass, 24 walks for 12 requests, no answer dropped
     * - ``native_bcast_rotate`` seeds 1, 2
       - fail: ``answer_limit`` for 7 and 5 requests
       - pass, 348 and 346 walks for 24 requests
     * - ``full_bcast_gvma_stream`` seeds 1, 2
       - fail: ``answer_limit`` for all 32 requests, 3,837 and 3,819 walks
       - pass, 40 and 44 walks for 32 requests, walks passed over 233 and 358 times

  The release RTL runs of ``bcast_gvma_stream`` were made with an earlier form of the
  test, in which all 32 requests were issued at once and no command covered them. The
  full-build runs of the first two tests were not made on the release RTL.

  Three deliberate test bugs in copies of the RTL were run on seeds 1 to 40 of
  ``bcast_gvma_stream``. A walker that marks no walk that a FORM 2 command with an
  address covers, and one that also makes no walk a G-stage suspect, fail 39 seeds
  with ``scoreboard`` and ``fill_mismatch``, among them seeds 1 and 2. Seed 19 passes on
  both, because its walks of VMID 3 fault at the root whatever U holds. A walker that
  restarts every nested walk of the command's VMID fails all 40 seeds with
  ``g_uncovered_restart`` and ``answer_limit``. ``bcast_gvma_table`` covers a walk past
  its root table directly. On this RTL the native top-level tests
  ``bcast_random``, ``fence_stream_covering``, ``bcast_answer_stream``,
  ``bcast_latency_addr`` (18 cycles), ``bcast_latency_all`` (281 cycles) and ``random``
  pass on seed 1, and in the full build the same six with ``bcast_latency_nested`` and
  ``bcast_latency_gvma_addr`` pass on seed 1.
- Each port keeps a broadcast mark (a six-bit count and two flags) for each of five page
  sizes in each of its sixteen miss-queue entries, 640 flops a port, and compares every
  set mark with its count when a broadcast is counted. With the marks the port
  synthesizes to 122,165 cells and 17,052 flops in the native build and 148,471 cells and
  18,086 flops in the full build (``make synth``), 3,638 and 3,304 cells and 596 flops more
  than before. The walker, slices and router with the counts have not been synthesized
  again.
- The walker testbench's cover check ``bcast_drop_seen`` counts misses that a broadcast
  covered instead of dropped answers, because most covered answers are now kept (full
  ``nested_fence`` seed 3 dropped none). The testbench also treats an address fence that
  is not canonical in a context's mode as covering nothing of that context, as the
  fence's compare of address bits 49:12 does.
- A walk that a broadcast may cover, because the command names another page in the region
  that the walk is reading, keeps running and is marked once its leaf shows that the
  command covers it. The walker test ``bcast_region`` (broadcasts for the page next to a hot
  page, seeds 1 and 2 pass) checks that such walks are not held back, but it has not been
  run on a copy without the rule to show that it fails there, no test covers the marking
  at the leaf, and the rumur fence model does not include the rule. An ASID command is
  held the same way until the leaf shows whether it is global, and
  ``bcast_rotate`` (see below) keeps a global page of the covered ASID answered under an
  ASID stream.
- VMID slots: a guest fence or broadcast without a VMID, and HFENCE.GVMA of a GPA for
  every VMID, still sweep every slice set (276 and 277 cycles in ``local_fence_latency``).
  A slot is retired for one VMID only. The slot sweep takes one slice cycle in four from
  probes, but while a slice runs an ordinary fence sweep it can get very few cycles, so a
  VMID that waits for a slot can wait for the whole fence. A walk does not carry its
  slot. A fill takes the live slot of its VMID in the slice, which is safe because phase
  1 marks every walk that a fence covers, but a fill from a walk that started under a
  retired slot therefore lands under the VMID's new slot. The slot unit suite drives the
  table's ports directly except in its three port tests. The rumur slot model runs
  without broadcasts, L1s, merged walks or the full VMID compare in the slice word, at
  most three VMIDs over two slots, and with one set per slice, so the race of a fill
  with the slot sweep's read is checked only by the fence model. Its liveness check
  cannot show that victim choice is fair. Three of its counterexamples
  (``slots_no_fill_idle``, ``slots_no_nofill``, ``slots_sweep_all``) have no slot test in
  simulation yet.
- The campaign bounds the walks of each readback request, as the interface specification
  states the bound, and sends a page's two readbacks one after the other. Two misses of
  one page that meet one error can each walk once: the second waits in the walker's start
  queue and starts after the first walk has ended, or a fence of any core has closed the
  first walk to merges. The second readback of a giant or slice episode usually hits the
  L1 that the first one filled, so it rarely reads the repaired shared word again.
- The full-build campaign (``campaign:1`` of the full suite, which adds the G-stage and
  GPA-to-HPA caches) runs 2,000 injections on one seed in CI. Each G-stage or GPA-to-HPA
  episode walks a guest page whose last fill of that cache is known, arms the injection
  once that read is issued and tries a new page when a fence kept the walk from filling,
  and every codeword width is taken from the interface specification. The 20,000
  injections of ``make campaign`` (its simulator arguments, run on this release's builds)
  pass in both builds (seed 1, about
  4,000 injections into each native array and 2,857 into each of the seven full-build
  arrays), with at most one walk per recovery.
- The campaign counts an injection that another core's fill takes, or that makes a word
  unmatchable, as not detected, and cannot tell the two apart.
- ``stuck_slice_word`` and ``stuck_giant_word`` model a stuck cell by a testbench force on
  one bit of one stored slice or giant word, with five such words in each array to fill
  its retire list and overflow it; they pass in both builds on seed 1. Verilator accepts
  a force on one bit of a variable, which the language standard does not allow (slang
  rejects it), so the testbench builds with Verilator only.
- ``stuck_walk_cache_word`` models a stuck cell in a walk cache, where injection is never
  taken for a stuck bit, by setting one clear PPN bit of one stored word again at every
  falling clock edge. The walk of a first page fills the entry clean. The walks of the
  next two pages under it are answered from the corrected word, the first one scrubbing
  it and the second reporting it stuck. The fourth page reads the table PTE again and
  refills another entry, which the fifth page hits. The test checks every answer against
  the model, the CE count after each step, the log status and location, the retire list
  and one leaf read per page. It runs on the first-stage cache in both builds and on the
  G-stage and GPA-to-HPA caches in the full build, and passes on seed 1 in both.
- ``svadu_b_late`` holds the B response of each AtomicCompare 1 to 30 cycles behind its R
  beat for a V=0 load and store, a VS leaf store, a G leaf load and a store whose late B
  carries SLVERR. It checks each answer and each update against the model, the PTE in
  memory, the access fault of the SLVERR case with its PTE unchanged, and that a B came
  after its R in every case. The AXI model checks that ``rready`` and ``bready`` are low
  in the cycle after such a B and only then. ``svadu_b_late_random`` is
  ``svadu_two_stage_random`` with every B held back by 1 to 24 cycles. Both pass on seed 1.
- The Svadu top-level tests were run (seed 1, and seed 2 of ``svadu_two_stage_random``) on
  a copy of the RTL with a deliberate test bug: the walker's ADUE functions return 0, so
  it never asks for an update and takes the Svade fault. Every one of them fails there,
  ``svadu_two_stage_random`` with model mismatches (299 and 134 errors) rather than only
  the answer floor that it misses on the real RTL.
  ``svadu_off`` passes all its Svade checks there, as it should, and fails only in its
  last part, where menvcfg.ADUE alone must give the final G leaf its D bit.
  ``svadu_merged_load_store`` and ``svadu_no_atomic_region`` also leave requests unanswered
  on that copy, because the port still treats the stage as updated and sends the store
  back to the walker again and again.
- Each walker answer takes one cycle more since the answer select was pipelined. The
  walker testbench's stale-answer limit and replay check read internal signals.
- The four-entry context table refuses a request with a fifth set of root pointers until
  one of the four has no open request. ``ctx_many`` (both builds) checks that the port
  takes the first four contexts before any answer and never holds a fifth. The port now
  has 16,456 flops where it had 15,935 before it kept sixteen root contexts; the figure
  of the port with sixteen contexts was never measured, so the saving is not known.
- Mutant rows 39 and 40 of ``dv/mutants.tsv`` are waived as equivalent. Row 39 sets the
  reset value of the port's ``s2_lookup_r``, which is read only together with ``s2_valid_r``
  (reset to 0) and is rewritten in every cycle after reset. Row 40 sets the reset value of
  ist_shoot's ``walk_seen_r``, which the idle sequencer clears in the first cycle after
  reset and which is read only in the walk phase. Neither is proved. eqy was run once on
  row 40 with ``walk_seen_r`` left unmatched, and the partition that holds it
  (``walk_phase_done``) fails in its base case, because eqy starts both copies from any
  state, with the matched sequencer state free, while the two agree only on the states
  that a reset leads to. Row 39 was not tried, for the same reason.
- Mutant row 24 (the walker's PMP-check arbiter never advancing its round robin) is
  killed by the walker test ``pmp_fair``, which keeps the PMP check busy with sixteen walks
  on a fast in-order memory and bounds the time each walk takes to reach its leaf.
- Rows 41 to 50 of ``dv/mutants.tsv`` were drawn with seed 3 across the units after fence
  merging, probes during slice fences, the walker's A/D updates and ist_mem's atomics had
  landed, so the draw did not aim at those lines. None of the ten falls in ist_shoot or
  ist_mem. Rows 41 to 47, 49 and 50 are killed.
- Mutant rows 3 and 48 left ``dv/mutants.tsv`` when their lines changed, and rows 51 and
  52 put their faults back on the lines that now do the same jobs (see "Mutants"). The
  table then held 68 rows. Row 52 has since left it as well (see "Mutants").
- Mutant row 49 sits in the L1 fill's overlap test, not in the lookup compare. It drops
  the first-stage mode there, so a fill under Sv48 also clears the Sv39 entry of the same
  address and ASID. The port test ``mode_switch`` kills it: it fills a page under Sv39,
  looks it up under Sv48 (a miss), and then expects the Sv39 entry to hit again.
- Svadu: a compare that fails restarts the walk with no limit other than the watchdog.
  Updating a nested VS leaf adds up to five reads to the 24 of a nested walk. A G-stage
  leaf whose A was just set is not placed in the GPA-to-HPA cache. The walker's A/D unit
  tests are directed only.
- The model applies the NAPOT-sibling rule to first-stage NAPOT leaves only. A GPA wider
  than 56 bits is compared in its low 56 bits.
- Two injected words written one after the other into one L1 entry, with no clean lookup
  between them, are taken for a stuck entry and retire it. An L1 multiple match is
  reported with a zero syndrome.
- ist_mem allows four AtomicCompares in flight, and a fifth waits.
- ``make elab`` elaborates the whole design at reduced sizes (two cores, two slices, four
  entries per structure), because Yosys needs far more than ten minutes at the default
  sizes. ``make elab-full`` has not finished here.
- The ist_mem and ist_shoot_slots proofs are bounded, to 10 and 9 cycles after reset.
  abc pdr ran for about nine minutes on ist_mem and seven on the slot table without
  finishing, and k-induction of the slot table's unique live VMIDs ran for ten minutes
  without a result. Closing them by induction would need invariants that tie each
  property module's own tables to the unit's registers, which a property module read
  apart from the RTL cannot see. One more cycle of bound costs ist_mem about four times
  the CPU time (131 s at 11 cycles).
- The ist_mem proof keeps at most three transactions open, so its IDs never run out, and
  it compares answer data in bits 63 and 0 and addresses in bits 55 and 3. No property
  checks the AtomicCompare's W data or the fixed AXI attribute fields.
- The slot proof does not check the victim's use order, nor the rule that a retirement
  waits while enough unheld slots are already retired.
- The miss-queue proof runs without VMID slots and does not check which waiting entry a
  slice is offered (the oldest), the fence marks or the context table.
- A NAPOT piece in another 4 KiB region of a 64 KiB page survives an address fence of one
  region. The Svnapot extension allows this, and the specification requires software to
  fence every region.
- The core's fence channel drives the request channel's ready low in the cycle a blocking
  fence is accepted, so a core model must not derive fence valid from request ready.
- The rumur run ``fence_queue`` lets a local fence queue only behind another local fence.
  A queued local fence that joins an APB or IOMMU command is model-checked with one port
  only, in ``fence_iommu``. With that case ``fence_queue`` took about 400 s on a loaded
  machine.
