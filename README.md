# Isiolo-TLB

Isiolo-TLB is the address-translation subsystem of an eight-core RV64 cluster: private
L1 instruction and data TLBs per core, a shared L2 TLB in eight slices, sixteen page-table
walkers with walk caches, a fence and broadcast invalidation engine, error logging,
injection and recovery, and an APB4 register file. It is written in SystemVerilog. Two
builds share the RTL and the ports: the native build (`rtl/ist_native.f`, one stage of
translation, Svade) and the full build (`rtl/ist_full.f`, two-stage translation with
VMIDs and hardware A/D updating).

```
 core[0..7] --> ist_core_port[0..7] --probe--> ist_router --------> ist_slice[0..7] --miss--> ist_walker <--> ist_walk_cache
   ^   (ITLB 32, DTLB 48,      ^       (iSLIP allocator,             |                          |   ^   (first stage, G-stage,
   |    miss queue 16)         |        1G/512G giant array,         |      fill                v   |    GPA-to-HPA)
   +------ response -----------+------- response crossbar) <--- hit -+  <--------------- ist_pmp, ist_mem --> AXI4 master
 APB4 --> ist_regs <--> ist_ras (logs, counters, injection, watchdog, retire lists)
                   <--> ist_shoot (local fences, broadcast command queue, IOMMU command queue, three ordered phases) <--> IOMMU requests, completions
```

## Status

Release 1.0 with the first item of the later work: invalidation requests from the
system IOMMU, in both builds, and the broadcast-stream rules that it rests on (exact
broadcast counts, G-stage address commands that cover only the walks that used the
page, walkers that rotate under covering streams, and guest commands without a VMID by
slot retirement). The repository holds the RTL of both builds with their file lists, the
top-level and unit testbenches with the C reference model, the register header, the
specification and design documents in `doc/`, the Murphi models of the fence protocol,
the SymbiYosys proofs, the mutant table, and the synthesis, layout and netlist flows in
`syn/`. Every unit and the top of both builds keep the 375 ps of slack that we require
before placement on this RTL (`make synth`, full top 481.8 ps, full walker 540.3 ps).
Every unit of the full build is laid out without a DRC violation, an unrouted net or
negative slack at either corner, the large ones at reduced sizes and the slice at 64 sets
(`make pnr`), and the netlist tests pass in both builds on this RTL (`make netlist-test`).
Every random test draws the same traffic from its seed in every build. The open points
are in the known issues.

## Features

- Sv39 and Sv48 translation with 4 KiB, 2 MiB, 1 GiB and 512 GiB pages and Svnapot
  64 KiB pages, Svpbmt pass-through with PBMTE, SUM and MXR, canonical-address checks,
  every page-fault cause of the privileged specification and Svade faults on clear A and D.
- Full build: V=1 requests through the VS-stage (Sv39, Sv48 or Bare) and the G-stage
  (Sv39x4, Sv48x4 or Bare) with 16-bit ASIDs and 14-bit VMIDs, nested walks of up to 24
  reads, stage kinds in every tag and merge key, guest-page faults with the faulting GPA
  and the implicit-access flag, and a guest-page fault found on a cached entry walked
  again to report its GPA.
- L1 ITLB and DTLB per core (fully associative, SEC-DED check bits used for detection with
  one codeword check per lookup), hits answered two cycles after acceptance, hits under
  misses from a 16-entry miss queue, and an answer slot that lets misses stream at one per
  cycle per port. Replacement is a pseudo-LRU that serves every entry at any size (three
  subtrees of 16 under a use-ordered root for the 48-entry DTLB), with the next victim
  kept in a register. Each port keeps the root pointers of its open requests in a
  four-entry context table.
- Eight L2 slices of 8 ways by 256 sets in single-port RAM wrappers, with two way groups so
  that the 4 KiB and 2 MiB probes of one address are read in the same cycle, a three-stage
  lookup pipeline, SEC-DED with correction and scrub, and a 16-entry giant-page array.
- Sixteen walkers sharing one step pipeline, a 128-slot requester table that merges misses
  to one page, a first-stage non-leaf walk cache, and in the full build a 32-entry G-stage
  non-leaf cache and a 64-entry GPA-to-HPA cache, all with SEC-DED. PMP and PMA checks of
  every page-table read, and an AXI4 master with sixteen IDs and out-of-order responses.
- Full build: hardware A/D updating (Svadu, menvcfg.ADUE and henvcfg.ADUE) with one AXI5
  AtomicCompare per PTE in walk order and a write PMP and PMA check before each. A store
  or AMO merges only into a walk that will set D, so a store is sent back for D at most
  once. A failed compare restarts the walk. When an update fails, a merged requester
  takes the walk's fault only if its own access needed that update. The others are
  answered from the leaf of a single-stage walk, or else wait for a walker once more and
  walk alone, so stores of the page that keep failing cannot hold them off. The native
  build issues no AW or W transfer.
- Local SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA in every form, the Svinval forms, and the
  three-phase fence order (walks, then shared arrays, then ports). A local fence marks the
  walks it covers no-fill and the covered misses in flight no-L1-fill, and never restarts
  or reissues anything. Fences of several cores are merged when one covers the others.
- Broadcast invalidation: an eight-command queue behind APB with sequence numbers, a
  completion interrupt, a refusal count and a hold bit. A broadcast restarts the covered
  walks, invalidates every L1, slice, giant entry and walk cache, and drops and reissues a
  covered miss whose result is older than the broadcast, so each covering broadcast costs
  a request at most one walk. A walk that a broadcast does not cover takes its count, so
  streams of other commands never age a result. A FORM 2 command with an address covers
  a walk only when the walk has used a G-stage translation of that page, and a walk that
  a broadcast restarts gives up its walker once its reads return, so uncovered requests
  keep getting walkers under a covering stream.
- IOMMU invalidation channel: a request and completion channel at the top with an ID of
  `IOMMU_ID_W` bits, a four-entry queue whose commands run as broadcasts, completions in
  acceptance order with an error status for a reserved form, a synchronous IOMMU-side
  reset that suppresses the completions of earlier requests, and three-way turns between
  local fences, APB commands and IOMMU commands. IOMMU_STATUS, IOMMU_ACCEPTED and
  IOMMU_ERRORS show the queue.
- Full build: VMID slots. A fence of one VMID, or a guest fence without a VMID for every
  live slot, retires slots instead of reading the slices, and the slices sweep retired
  slots in the background, every slot retired at the start of a pass in that pass. The
  native build keeps no guest words, so its slices finish a guest fence in the next cycle.
- Hart-local mode (the reset state) and global mode. A CTRL write that sets global mode
  runs a flush of every entry first, and fills that land during that flush replace the
  word of any core for their page, so global mode never starts with two words for a key.
  PBMTE is checked for each requester: an entry whose first-stage leaf, or any G-stage
  leaf of its walk, had PBMT not zero answers only requesters whose own menvcfg.PBMTE or
  henvcfg.PBMTE allows it, and walks merge only requests with the same enables.
- RAS: error logs with first-error capture and overflow, correctable-error counters with
  thresholds, per-array error injection, a walk watchdog, and a four-entry retire list per
  array kind. The C header is `sw/include/ist_regs.h`.

## Documents

`doc/interface.rst` specifies everything seen at the ports and registers, and
`doc/registers.rst` the register map. `doc/architecture.rst` explains the design,
`doc/microarchitecture.rst` fixes the channels between units, `doc/protocol_model.rst`
describes the Murphi models, `doc/design_review.rst` keeps the review table,
`doc/test_plan.rst` lists the cover points and the tests that reach them, and
`doc/verification.rst` gives the rules of the checks, the proofs, the mutants, the
coverage and the notes behind the known issues.

## Building and testing

The test command is

    make ci

which runs under one job server of `CI_JOBS` slots (6 by default):

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `lint/verilator.vlt` and the Makefile, each with its reason |
| `make elab` | Yosys reads both builds at reduced sizes and fails on any latch, combinational loop, undriven or multiply driven net |
| `make coverage` | every unit testbench, the QEMU cross-check of the reference model and the top-level tests of both builds, on builds instrumented for line and user coverage; fails on any failing run not listed in `dv/known_failures.txt`, on a build under 90% of its lines or branches, or on an unreached cover point not listed in `dv/coverage_known_gaps.tsv` |
| `make mutants` | the one-line RTL faults of `dv/mutants.tsv`, deliberate test bugs each applied to a copy of `rtl/` and run against the test that its row names, or proved equivalent with eqy |
| `make formal` | the SymbiYosys proofs of `formal/` and a Verilator run of the same properties |

`make test` runs the same suites as `make coverage` on plain builds. `.ci/run` installs
what these use and calls `make ci`. Outside CI:

| Target | What it runs |
|---|---|
| `make model` | the Murphi models with rumur (fence protocol, slice pipeline, VMID slots) |
| `make campaign` | the injection campaign of 20,000 injections in each build |
| `make synth` | every unit of both builds at its default sizes on ASAP7, timed with OpenSTA at the slow corner, then the top linked from every unit instance and timed across unit boundaries |
| `make pnr` | the stock OpenROAD flow on ASAP7 for each unit of the full build, the report of `syn/pnr_report.py`, then `make netlist-test` |
| `make netlist-test` | ist_top synthesized at the reduced sizes of `make elab` in each build: the top-level test `smoke` with its scoreboard on a copy of the netlist whose cells are replaced by their Liberty functions, under Verilator, and a start from X in Icarus on the vendor's cell models |
| `make equiv-slice` | eqy proof that the slice as split into its fence, sweep and repair modules equals the unsplit slice |
| `make elab-full` | `make elab` at the default sizes |

Every check of the top-level and walker testbenches has a fixed tag. A failing run listed
in `dv/known_failures.txt` is excused only when it fails exactly the one check that its
line names, and any other failure of that run fails CI (see `doc/verification.rst`).

`make synth`, `make pnr` and `make netlist-test` need the OpenROAD flow's platform files
in `FLOW_HOME`. One SDC (`syn/ist.sdc`) serves synthesis and layout: a 2.5 ns clock and
separate minimum and maximum input and output delays on every port, each with its reason.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with ABC, Yices and
Boolector, eqy, OpenSTA, OpenROAD, Icarus Verilog, gcc, Python 3, and from Debian
ccache, gcc-riscv64-unknown-elf, picolibc-riscv64-unknown-elf, qemu-system-riscv and
rumur. The requirements name Spike for the cross-check of the reference model. No package
registry that these machines reach serves Spike, so the nearest served ISA simulator,
QEMU's `qemu-system-riscv64` from Debian, stands in for it (`dv/xcheck/`).

## Measured results

Targets of the requirements, measured against a 40-cycle memory model:

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 miss that hits in its slice, no contention | at most 9 cycles | 9 cycles (met) | `make test` (top test `perf_latency`) |
| Eight cores missing every cycle, 4 KiB pages | at least 5 per cycle | 5.78 L1 misses per cycle (met), 0.00 L1 hits per cycle beside them | `make test` (top test `perf_tput_4k`) |
| Eight cores missing every cycle, 4 KiB and 2 MiB mix | at least 5 per cycle | 5.58 L1 misses per cycle (met), 0.00 L1 hits per cycle beside them | `make test` (top test `perf_tput_mix`) |
| Broadcast of one address, 16 walks in flight | at most 60 cycles | 18 cycles native, 22 full (met) | `make test` (top test `bcast_latency_addr` of each build) |
| Broadcast of every ASID, 16 walks in flight | at most 400 cycles | 281 cycles native, 285 full (met) | `make test` (top test `bcast_latency_all` of each build) |
| Broadcast of one address, nested walks in flight | at most 60 cycles | 22 cycles (met) | `make test` (full-build top test `bcast_latency_nested`) |
| Broadcast of every ASID, nested walks in flight | at most 400 cycles | 275 cycles (met) | `make test` (full-build top test `bcast_latency_nested`) |
| HFENCE.GVMA broadcast of one guest physical address, nested walks in flight | at most 60 cycles | 17 cycles (met) | `make test` (full-build top test `bcast_latency_gvma_addr`) |
| HFENCE.VVMA broadcast of one guest address, nested walks in flight | at most 60 cycles | 17 cycles (met) | `make test` (full-build top test `bcast_latency_vvma_addr`) |
| Broadcast of one VMID, nested walks in flight | at most 400 cycles | 17 cycles (met) | `make test` (full-build top test `bcast_latency_vmid`) |
| Broadcast of every form with ADDR (FORM 0, 1 and 2, with and without ASID and VMID), 16 walks in flight | at most 60 cycles | FORM 0: 18 native, 22 full; FORM 1 and 2: 17 full (met) | `make test` (top test `bcast_latency_forms` of each build) |
| Native FORM 1 and 2 with ADDR, 16 walks in flight | at most 60 cycles | 13 from APB, 12 from the IOMMU (met) | `make test` (top test `native_guest_form_latency`) |
| Broadcast of every form without ADDR, 16 walks in flight | at most 400 cycles | FORM 0: 279 to 288 native, 280 to 290 full; FORM 1 and 2: 17 full (met) | `make test` (top test `bcast_latency_forms` of each build) |
| IOMMU command of one address, 16 walks in flight, no APB command | at most 60 cycles | 17 native, 21 full, worst over every form (met) | `make test` (top test `iommu_latency` of each build) |
| IOMMU command of every ASID, 16 walks in flight, no APB command | at most 400 cycles | 278 native, 282 full, worst over every form (met) | `make test` (top test `iommu_latency` of each build) |
| Walks per recovery, 2,000 injections over every array with traffic | at most 1 | 1 (met), mean 0.25 native, 0.18 full | `make test` (top test `campaign` of each build) |
| Walks per recovery, 20,000 injections | at most 1 | 1 (met), mean 0.25 native, 0.18 full, on the RTL before the port's probe pick became an AND-OR and before the walker's walk-alone rule (not run again) | `make campaign` |

The throughput figures count only answers that missed the L1, and the tests print the L1
hits beside them. Each core cycles over 256 pages, so a 48-entry DTLB whose pseudo-LRU
serves every entry gets no hits. Before the pseudo-LRU change entries 33 to 47 of a DTLB
were never replaced, and 0.32 hits per cycle came from them. The figures come from the
plain builds of `make test` on this RTL. Every random stream of the top-level testbench
is seeded from the test seed and its own index, so the coverage builds draw the same
traffic, and each run prints a checksum of its requests to show it.
Local fences with sixteen walks in flight, from acceptance to done, are reported without a
target by `local_fence_latency` (`doc/verification.rst`).

A guest command without a VMID retires every live VMID slot, so guests then wait for
slots until the slices have swept them. With all 32 slots live and two slices of 256
sets, the first guest VMID was mapped again 270 cycles after the fence with idle slices,
1,147 cycles with a probe offered to each slice in every cycle, and 423 cycles when a
sweep pass was half done at the fence (slot unit tests `retire_all`, `retire_all_busy`
and `retire_all_mid_pass`, `make test`). Guests whose VMID finds a free slot wait a few
cycles only.

Coverage of this RTL (`make coverage`, in a clean-clone `.ci/run` of this RTL and testbench):

| Build | Lines | Branches | Before exclusions | Cover points |
|---|---:|---:|---|---|
| Native | 98.8% (2,743 of 2,777) | 98.1% (1,068 of 1,089) | 91.7% and 89.6% | all 114 points of the native build reached |
| Full | 99.6% (3,475 of 3,490) | 98.8% (1,353 of 1,370) | 98.8% and 97.7% | all 168 points of the full build reached |

Both builds meet the 90% of the requirements after the exclusions of
`dv/coverage_exclusions.tsv`, each with its reason. In the native build the full-build
logic is excluded, which is most of the difference before exclusions. Each build is
judged on its own cover points, and `dv/coverage_known_gaps.tsv` is empty. Per-file
figures are printed by `make coverage`.

Synthesis before placement on ASAP7 at the slow corner with a 2.5 ns clock and the port
delays of `syn/ist.sdc` (`make synth`), on this RTL. The port and slice numbers are input
straps tied at the top, so every unit is mapped once and the top links that one netlist
into each of its instances. ist_top is then timed whole, across the unit boundaries.
ABC maps for a delay target of the clock less the 250 ps input delay and the 375 ps
margin, because with the whole clock as its target it turns the walk caches' priority
picks into chains as long as the cache.

| Unit | Native cells | Native flops | Native area (µm²) | Native slack (ps) | Full cells | Full flops | Full area (µm²) | Full slack (ps) |
|---|---:|---:|---:|---:|---:|---:|---:|---:|
| ist_core_port | 118,100 | 17,285 | 16,952.8 | 749.1 | 141,919 | 18,279 | 19,735.2 | 796.3 |
| ist_router | 156,707 | 10,263 | 18,646.4 | 686.2 | 156,707 | 10,263 | 18,646.4 | 686.2 |
| ist_slice (plus 8 macros of 256x256) | 44,874 | 5,293 | 6,040.5 | 641.4 | 48,403 | 5,339 | 6,401.9 | 634.5 |
| ist_walker | 173,453 | 15,034 | 20,787.7 | 857.1 | 307,456 | 20,193 | 35,206.2 | 540.3 |
| ist_walk_cache | 39,295 | 4,341 | 5,659.0 | 625.6 | 136,905 | 16,264 | 20,009.0 | 387.6 |
| ist_mem | 3,479 | 635 | 488.4 | 1,617.6 | 5,222 | 1,016 | 753.5 | 1,583.4 |
| ist_pmp | 33,523 | 7,524 | 5,418.5 | 525.5 | 33,523 | 7,524 | 5,418.5 | 525.5 |
| ist_shoot | 25,152 | 3,703 | 3,593.0 | 1,253.7 | 25,276 | 3,703 | 3,646.1 | 1,253.7 |
| ist_shoot_slots | none |  |  |  | 11,073 | 1,768 | 1,553.2 | 711.6 |
| ist_ras | 19,382 | 2,309 | 2,589.7 | 524.1 | 19,382 | 2,309 | 2,589.7 | 524.1 |
| ist_regs | 2,736 | 396 | 388.2 | 1,491.5 | 2,490 | 396 | 366.6 | 1,465.7 |
| ist_top (plus 64 macros of 256x256) | 1,757,535 | 224,829 | 241,518.7 | 503.2 | 2,220,626 | 252,380 | 297,288.0 | 481.8 |

Both builds were run on this RTL, every unit and then the top (28 minutes for the full
build and 18 for the native one, beside the walker's layout and the top-level suites), and every unit of both builds and both
tops keep the 375 ps of slack that we require before placement. The tops' worst paths run
from a slice's fence queue count into the router's probe register (full 481.8 ps, native
503.2 ps), and timing the full top took 6.6 GB. A port's probe is an AND-OR of its
miss-queue entries under the one-hot oldest pick; written as a chain of priority muxes
it had left the full top 348.7 ps on the path from the miss queue into the router's
giant lookup (design review row C28). The rejoin pick of the walker, which had cost
-766 ps, picks through prefix trees (design review row C23), and the full walker's worst
path runs into its requester table (540.3 ps). The tightest unit is the full walk cache
(387.6 ps).

Layout with the stock OpenROAD flow on ASAP7 (`make pnr`, full build, 2.5 ns, WC and BC
corners, `syn/pnr_report.py`):

| Unit | Sizes | Cells after layout | Area (µm²) | Utilization | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Unrouted | Result |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| ist_regs | default | 4,560 | 537 | 44% | 1,163.4 | 36.0 | 1,605.4 | 29.4 | 0 | 0 | pass |
| ist_mem | default | 6,026 | 833 | 48% | 1,291.0 | 31.0 | 1,804.1 | 23.5 | 0 | 0 | pass |
| ist_pmp | default | 42,066 | 6,290 | 47% | 585.9 | 31.4 | 1,409.3 | 21.1 | 0 | 0 | pass |
| ist_shoot | default | 26,415 | 3,831 | 47% | 1,026.8 | 42.1 | 1,735.0 | 28.0 | 0 | 0 | pass |
| ist_ras | default, 28 error sources | 26,107 | 3,277 | 47% | 843.1 | 46.3 | 1,629.5 | 29.8 | 0 | 0 | pass |
| ist_shoot_slots | default | 12,108 | 1,750 | 48% | 246.8 | 58.3 | 1,339.5 | 37.9 | 0 | 0 | pass |
| ist_walker | 2 ports, 2 slices, 4-entry miss queues, 2 walkers | 28,691 | 3,791 | 47% | 713.6 | 51.1 | 1,566.0 | 30.1 | 0 | 0 | pass |
| ist_router | 2 ports, 2 slices, 4 giant entries | 23,742 | 3,337 | 48% | 695.0 | 36.8 | 1,514.4 | 25.6 | 0 | 0 | pass |
| ist_walk_cache | 4 entries in each cache | 24,225 | 3,598 | 45% | 625.0 | 48.2 | 1,576.2 | 32.8 | 0 | 0 | pass |
| ist_slice | 64 sets on 8 macros of 64x256 | 41,453 | 18,132 | 36% | 311.3 | 49.0 | 1,282.3 | 26.2 | 0 | 0 | pass |
| ist_core_port | 2 slices, 4-entry ITLB, DTLB and miss queue | 36,057 | 5,061 | 47% | 494.2 | 14.1 | 1,432.4 | 16.2 | 0 | 0 | pass |

Seven units were laid out on this RTL, one at a time on the 8-CPU machine: ist_walker
(60 minutes at four threads, with a peak of 10.6 GB in detailed routing, beside `make
synth` and the top-level suites) after its requester table's walk-alone rule, which
touches no other unit's sources; before that ist_core_port (34 minutes at six threads,
12.8 GB, beside `make synth`) after its probe pick became an AND-OR; and before that
change, which touches no other unit's sources either, ist_slice (52 minutes, with a peak
of 22.9 GB in detailed routing at six threads), ist_shoot_slots (24 minutes), ist_router
(31 minutes, 10.0 GB), ist_shoot
(24 minutes, 10.8 GB) and ist_regs (16 minutes at two threads, beside another layout). With the IOMMU statistics ist_regs has 1,403 ports,
and at 45% utilization the edge of its die holds only 1,396 pins, so it is laid out at
35%. ist_mem, ist_pmp, ist_ras and ist_walk_cache were laid out on earlier commits. For
each of them Yosys elaborates the RTL of that commit and this RTL, at the layout's sizes,
to the same flattened netlist (after `proc`, `flatten` and `opt`), so their rows stand.
ist_pmp has 42,452 cells after the flow's own synthesis and was laid out whole at its
default size, with 1 h 40 min of run time and a peak of 16 GB in detailed routing. The
units past 40,000 cells are laid out at the reduced sizes of `syn/pnr/config.mk`. The
slice at its default size, on eight 256x256 macros, did not route within the machine's
memory in two attempts, so it is laid out at 64 sets on the platform's 64x256 macros,
with the platform's 10 µm macro halo and 35% utilization for pin escape. No layout uses
an ECO or a metal change, and the tree holds no such scripts.

The netlists of ist_top at the reduced sizes of `make elab` pass `make netlist-test` in
both builds on this RTL. Verilator runs `smoke` with the full scoreboard on a copy of
each netlist whose cells are replaced by their Liberty functions, and Icarus starts the
netlist with the vendor's cell models from X. `smoke` sends one IOMMU command (FORM 0
with an address) during its traffic, and the IOMMU agent checks its completion.

| Build | Cells | Synthesis | `smoke` on the netlist | Start from X |
|---|---:|---:|---|---|
| Native | 169,845 | 389 s | pass, 654 answers, 679 checks | pass, 2,000 cycles |
| Full | 253,287 | 626 s | pass, 654 answers, 679 checks | pass, 2,000 cycles |

The netlist tests took 41 minutes, run by `make pnr` after the walker's layout with
nothing beside them, with a peak of 4.1 GB in the full build's Verilator run. On a copy of the netlist wrapper with a deliberate test bug (bit
12 of core 0's physical addresses inverted) `smoke` failed with 614 scoreboard errors, on
the RTL before the release 1.0 timing changes.

CI time: a clean clone of this RTL and testbench ran `.ci/run` with an empty HOME in 52.9
minutes (3,171 s of wall time) on an 8-CPU machine with nothing beside it,
its packages already installed and the compiler cache empty. That machine ran the same
work about 1.8 times slower than the machine of the earlier 29.2-minute run (1,749 s), and
the CI run of the previous version, with the same tests less two, took 1,977 s (33 min).
`make mutants` took 2,196 s (8,796 s of CPU), the native top-level suite 2,925 s (4,842 s
of CPU) and the full one 3,131 s (6,169 s of CPU), beside the unit suites, `make formal`
(30 tasks and runs, all passing) and the lint and elaboration jobs. The suites gave 909
passed and 0 failed, with the one listed known failure, the coverage judge passed with
the figures above, and `make mutants` gave `75 killed, 3 proven, 2 waived, 0 failures`.
The work is bound by CPU time: the instrumented top-level runs take about 1.75 times as
long as plain ones, and a mutant of the walker's step or next-state logic changes every
walker instance's generated code, so its build takes little from the compiler cache.
The top-level suites start their longest runs first and run one test per CPU. A machine
that must first install the packages adds the download and installation time.

## Known issues

Failing runs listed in `dv/known_failures.txt` (each fails only the check named):

- `top:random_fast:4 random_fast_hit_share`: the test requires that L1 hits are at least
  half of the answers, to show that its traffic exercised the L1s. Seed 4 sends IOMMU
  commands beside its core traffic, whose every-ASID forms keep the fence sequencer busy
  for much of the run, so the cores are refused in most cycles and cold and in-flight
  misses outweigh the hits: 467 of 1,125 answers (42%) are hits, every one checked by the
  scoreboard and right. The seed draws the same traffic in the plain and the
  instrumented build (the same trace checksum), and seeds 1 to 3 and 5 to 10 pass.

Missed targets and work not done:

- Layout: the slice at its default size (eight 256x256 macros) was stopped twice by the
  memory limit in detailed routing (14 GB at eight threads, over 20 GB at four) after
  clock-tree synthesis had shown no setup or hold violation, so it is laid out at 64
  sets, where detailed routing took 22.9 GB of the machine's 23 GB. ist_core_port,
  ist_router, ist_walker and ist_walk_cache are laid out at reduced sizes only, as
  planned, and the top is not laid out.
- `make equiv-slice` does not pass on this RTL (see the weaknesses below).
- CI time: the requirements aim at half an hour. The CI run of the previous version took 33
  minutes, and a clean-clone run of this tree took 52.9 minutes on a slower machine (see
  CI time above). Starting the longest top-level runs first saved 107 s there; leaving
  out the mutants' unmutated runs saved no CPU time and was taken back.
- Netlist tests: with the vendor's cell models in place of the Liberty functions, the
  Verilator run of `smoke` on the native netlist stops at cycle 52 on `a_req_stable`.
  The vendor flops write their outputs at the clock edge before the core model's clocked
  process reads request ready, so the model acts on the ready of the next cycle while the
  port and the assertion use the ready from before the edge. The testbench's agents do
  not yet take the design's outputs as sampled before the edge, as the IOMMU monitor
  does. The Icarus start from X uses the vendor's models and passes.
- The rumur fence model checks IOMMU commands with one port and a queue of two
  (`fence_iommu`, 1,826,571 states in 24 s of `make model`). With two ports and queued
  local fences the run had not finished at 49 million states. It does not check the
  order of IOMMU completions, the IOMMU reset or that APB and IOMMU commands never merge,
  which the ist_shoot proofs cover. It models the new count rule with a stream of
  broadcasts of other pages, but not suspects.

Weaknesses of the checks:

- `svadu_store_under_loads` did not fail on the RTL before the store rule; the hang is
  shown by the walker test `store_among_loads`, which failed there after six tries.
- `load_in_store_stream` (full build) holds the load to the two walks that it measures
  alone (the store's and the load's) plus 256 cycles for the wait for a walker, an
  allowance of two cycles for each requester slot, not a measured wait. Its scenario has
  no cover point: the test itself requires 20 or more failing stores of the page while
  the load waits. It failed on the RTL before the walk-alone rule in all three of its
  phases.
- `park_local_fence` holds a load parked behind a walk that a local fence marks to the
  rest of that walk plus a load measured alone and 32 cycles for the probe again and the
  wait for a walker, an allowance, not a measured wait. It reaches the case by trying
  delays (the first delay reached it in both builds) and has no cover point. It does not
  check a request that parks again behind a second marked walk, and it was not run
  against a copy of the design with a deliberate test bug.
- `r6_vmid_flip` and `r6_asid_flip` failed on seven of eight deliberate test bugs in the
  walk caches, the giant array, the slice's check of giant words and the DTLB, and
  missed a first-stage walk-cache lookup that skips the check against the corrected
  word. Their neighbours now have level-1 tables of their own: native `r6_asid_flip`
  fails on that deliberate test bug (scoreboard and `r6_neighbour_hit`) and passes on
  this RTL. `r6_vmid_flip` has not been run against it.
- `wait_fences` and `settle()` wait until every directed fence has been sent and is done.
  `drain()` can still return before a fence pushed just before it is sent.
- `bcast_region_rule` checks the region rule for walks that a broadcast may cover. On a
  copy of this RTL whose suspect walks are never marked (a deliberate test bug) the
  native run fails with stale answers (scoreboard and `region_stale_answer`); the full
  build was not run against that copy.
- `bcast_answer_stream` checks a bound looser than the interface's, because covering
  broadcasts come faster than one walk. `bcast_answer_spaced` spaces them by more than
  one walk so that the bound binds, and catches a restarted walk that keeps the
  broadcast count of its first start (a deliberate test bug, native build, with the
  design's assertion `a_seen_restart` also removed); `bcast_answer_stream` and
  `bcast_answer_kept` do not. Every broadcast test takes completion from BCAST_COMPLETED
  over APB or from the interrupt.
- Mutant rows 61 and 66 are killed only by assertions. Row 61 changes the generate
  condition of an assertion and no logic, and row 66's assertion calls the mutated
  function.
- The broadcast count compare rests on the assertion `a_seen_window` (results reach their
  port less than 24 broadcasts behind), not on a proof.
- The rumur fence model checks the walk bound with one port only, runs `fence_queue`
  without broadcasts, treats every entry as shared by all cores, and leaves out the
  switch to global mode. The slot model has no broadcasts, L1s or merged walks, and three
  of its counterexamples have no slot test in simulation.
- Proofs: the ist_mem, ist_shoot_slots and followed-command ist_shoot properties and the
  48-entry pseudo-LRU are bounded (10, 9, 22 and 18 cycles); the shoot proof uses 2-entry
  core fence queues and does not check the fence acknowledgements to the cores; the ECC
  proof covers ist_ecc_dec, not the L1's own syndrome check; the ist_mem proof keeps at
  most three transactions open; the miss-queue proof runs without VMID slots.
- Mutant rows 39 and 40 are waived as equivalent by argument, not proved.
- The shoot unit bench checks start bounds against the longest operation of each kind
  seen so far in its run, so a test run in its suite is held to looser figures than the
  same test run alone, and it checks no start bound for local fences.
- Mutant row 76 is proved equivalent on ist_shoot at two cores, two slices and queues of
  two only (`dv/equiv/shoot_iommu_pick.eqy`). No parameter reaches the changed line, and
  a proof at the default sizes did not finish within the runner's half hour.
- `bcast_answer_kept` counts a walk per start: a read of the page's path no deeper than
  the previous read starts a walk. A restart that the walk cache lets begin below where
  the abandoned walk stopped is not seen, so the count is a lower bound. The count has not
  been shown failing on a deliberate test bug: on the one copy tried (a restarted walk
  keeps its old broadcast count) the walker's assertion `a_seen_window` stopped the run
  before the test's own check.
- `make equiv-slice` does not pass on this RTL. Its unsplit reference predates both the
  native guest-fence change and earlier slice changes, and a run stopped after 1,614
  proved partitions had six not equivalent (`fence_done_r`, `fence_hold_r`,
  `seen_count_r`, `fill_alive`, `fill_write`, `inj_take`). The reference has not been
  brought forward.
- The walker bench's check that a FORM 2 command with an address leaves alone the walks
  that it does not cover (`g_uncovered_restart`, `bcast_gvma_stream`, full build) follows
  walks by their first-stage walk-cache lookups. It therefore judges nested walks only,
  and sees a wrongful restart as a new walk of the same page while the request waits.
  G-only walks under such commands are not checked. `bcast_gvma_stream` passes on seeds
  1 to 40.
- The broadcast-stream tests were not shown failing on the release RTL at the top level:
  the walker unit tests `bcast_stream_count` and `bcast_rotate` failed there (native) and
  `bcast_gvma_stream` (full), the slot tests `retire_all`, `retire_all_busy` and
  `retire_all_mid_pass` failed on the slot table before its change, and the native
  `bcast_stream_uncovered` passed on the release RTL, because its stream of other pages
  reaches about one command in 70 cycles where the failing case needs about one in 20.
- The campaign counts an injection that another core's fill takes, or that makes a word
  unmatchable, as not detected, and two misses of one page that meet one error can each
  walk once.
- `stuck_slice_word` and `stuck_giant_word` force one stored bit from the testbench, which
  Verilator accepts and the language standard does not, so that testbench builds with
  Verilator only.
- Two injected words written one after the other into one L1 entry, with no clean lookup
  between, are taken for a stuck entry and retire it.

Performance and behaviour that the specification allows:

- A port marks every miss that a local fence could cover at any page size, so some L1
  fills are skipped that a page-size judgement would keep, and the port judges access
  faults at 512 GiB, so a broadcast of another address in the region costs such a request
  a walk.
- In hart-local mode a fence of every entry still writes every slice word, which
  removes the slice entries of every core. A guest fence without a VMID retires every
  live slot, so it drops the slice entries of every guest, and a local HFENCE.GVMA with
  an address still marks every nested walk of its VMID no-fill.
- In `two_stage_random` the sequencer is busy in most cycles, because fences without
  address or ASID write every slice word and ASID fences sweep every set.
- A compare that fails restarts its walk with no limit other than the watchdog, as the
  interface specification states. A G-stage leaf whose A was just set is not placed in
  the GPA-to-HPA cache.
- A NAPOT piece in another 4 KiB region of a 64 KiB page survives an address fence of one
  region, which the Svnapot extension allows.
- The core's fence channel drives request ready low in the cycle a blocking fence is
  accepted, so a core model must not derive fence valid from request ready.
- A walk cache writes a fill in the cycle after it arrives, so a lookup finds it from
  the second cycle. A port takes whether a miss's VMID slot is live from the previous
  cycle, so a probe may carry a slot that a fence retired one cycle earlier; the slice
  finds the slot dead and the miss walks. The G-stage and GPA-to-HPA caches miss when
  the first matching entry is on the retire list, even if another entry matches.
- `make elab` elaborates at reduced sizes, and `make elab-full` has not finished here.
