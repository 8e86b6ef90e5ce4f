# Isiolo-TLB

Isiolo-TLB is the address-translation subsystem of an eight-core RV64 cluster: private
L1 instruction and data TLBs per core, a shared L2 TLB in eight slices, sixteen page-table
walkers with walk caches, a fence and broadcast invalidation engine, error logging,
injection and recovery, and an APB4 register file. It is written in SystemVerilog. Two
builds share the RTL and the ports: the native build (`rtl/ist_native.f`, one stage of
translation, Svade) and the full build (`rtl/ist_full.f`, two-stage translation with
VMIDs and hardware A/D updating). The full build's two-stage walks and A/D updates work in
directed tests, but its random tests do not work yet (see the known issues).

```
 core[0..7] --> ist_core_port[0..7] --probe--> ist_router --------> ist_slice[0..7] --miss--> ist_walker <--> ist_walk_cache
   ^   (ITLB 32, DTLB 48,      ^       (iSLIP allocator,             |                          |   ^   (first stage, G-stage,
   |    miss queue 16)         |        1G/512G giant array,         |      fill                v   |    GPA-to-HPA)
   +------ response -----------+------- response crossbar) <--- hit -+  <--------------- ist_pmp, ist_mem --> AXI4 master
 APB4 --> ist_regs <--> ist_ras (logs, counters, injection, watchdog, retire lists)
                   <--> ist_shoot (local fences, broadcast command queue, three ordered phases)
```

## Features that work in this release

- Sv39 and Sv48 translation with 4 KiB, 2 MiB, 1 GiB and 512 GiB pages and Svnapot
  64 KiB pages, Svpbmt pass-through with PBMTE, SUM and MXR, canonical-address checks,
  every page-fault cause of the privileged specification and Svade faults on clear A and D.
- Full build: V=1 requests through the VS-stage (Sv39, Sv48 or Bare) and the G-stage
  (Sv39x4, Sv48x4 or Bare) with 16-bit ASIDs and 14-bit VMIDs, nested walks of up to 24
  reads, stage kinds in every tag and merge key, guest-page faults with the faulting GPA
  and the implicit-access flag, and a guest-page fault found on a cached entry walked
  again to report its GPA. Passing full-build top tests: `two_stage_smoke`,
  `two_stage_sizes`, `guest_faults`, `r1_merge`, `split_superpage`, `ctx_many`, `smoke`,
  `bcast_latency_addr`, `bcast_latency_all`, `bcast_latency_nested`, `bcast_latency_vmid`,
  `bcast_latency_gvma_addr`, `bcast_latency_vvma_addr`, `vmid_late_fill`,
  `bcast_queue_full`, `bcast_during_gstage_read`, `fence_storm`, `fence_stream_covering`,
  `bcast_random`,
  `local_fence_latency`, `stuck_slice_word`, `stuck_giant_word`, `bus_error_levels` and
  `campaign`, and for A/D updating `svadu_r2_d_both`,
  `svadu_r2_gstage_wp`, `svadu_merged_load_store`, `svadu_compare_fail`,
  `svadu_atomic_slverr`, `svadu_atomic_decerr`, `svadu_no_atomic_region` and `svadu_off`,
  and `two_stage_random`, `svadu_two_stage_random`, `vmid_many`, `vmid_late_fill`,
  `bcast_latency_gvma_addr`, `bcast_latency_vvma_addr`, `bcast_gvma_vs_leaf`,
  `mxr_table_page` and `wc_ue_shared_s1`, `wc_ue_shared_g` and `wc_ue_shared_gpa`,
  `fence_stream_unrelated`, `r6_vmid_flip`, `bcast_answer_kept` and
  `bcast_answer_stream`, and `random` and `fence_race` (seeds 1 to 3), `hart_local`,
  `global_mode` and `global_switch`.
- L1 ITLB and DTLB per core (fully associative, tree pseudo-LRU, SEC-DED check bits used
  for detection with one codeword check per lookup), hits answered two cycles after
  acceptance, hits under misses from a 16-entry miss queue, and an answer slot that lets
  misses stream at one per cycle per port. Each port keeps the root pointers of its open
  requests once per distinct set, in a four-entry table with use counts.
- Eight L2 slices of 8 ways by 256 sets in single-port RAM wrappers, with two way groups so
  that the 4 KiB and 2 MiB probes of one address are read in the same cycle, a three-stage
  lookup pipeline, SEC-DED with correction and scrub, and a 16-entry giant-page array.
- Sixteen walkers sharing one step pipeline, a 128-slot requester table that merges misses
  to one page, a first-stage non-leaf walk cache, and in the full build a 32-entry G-stage
  non-leaf cache and a 64-entry GPA-to-HPA cache, all with SEC-DED. PMP and PMA checks of
  every page-table read, and an AXI4 master with sixteen IDs and out-of-order responses.
  In the full build the walker sets A and D with AXI5 AtomicCompare (Svadu, enabled by
  menvcfg.ADUE and henvcfg.ADUE), one per PTE in walk order, with a write PMP and PMA
  check before each one. A failed compare restarts the walk, and the native build
  issues no AW or W transfer.
- Local SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA in every form, the Svinval forms, and the
  three-phase fence order (walks, then shared arrays, then ports). A local fence marks the
  walks it covers no-fill and the covered misses in flight no-L1-fill, and never restarts
  or reissues anything. When the sequencer starts a fence it also takes the queued fence
  of every other core that the chosen one covers, and runs the port phase on all of their
  ports. Slices keep answering probes and taking fills while they run a fence. In
  hart-local mode a local fence removes only the slice, giant, walk-cache and walk state
  of the cores whose fences it carries (a fence of every entry still writes every slice
  word, which is allowed over-invalidation), and in global mode it removes every core's.
  In the native build the H forms finish in the cycle after they are accepted.
- Broadcast invalidation: an eight-command queue behind APB with sequence numbers, a
  completion interrupt, a refusal count and a hold bit. A broadcast restarts the covered
  walks, invalidates every L1, slice, giant entry and walk cache, and at every port drops
  the result of a covered miss when that result was read before the broadcast reached its
  source, and reissues the miss. The walker pool, the slices, the giant array and the
  ports count broadcasts, and every result carries the count of the walk start or restart
  or the slice and giant reads that it came from, so a walk that a broadcast restarted
  answers without a second walk. A walk or miss is restarted or reissued only when the
  command covers its page, judged at the page size once the walk has found it. Broadcasts
  take turns with local fences and also take the queued local fences that they cover.
- Full build: VMID slots. Slice words carry one of 32 VMID slots beside the VMID. An
  HFENCE.VVMA or HFENCE.GVMA of one VMID, local or broadcast, with or without an address,
  retires that VMID's slot instead of reading the slices, and the slices sweep retired
  slots in the background at one cycle in four. A guest miss whose VMID has no slot waits
  for one, and when all 32 are live the least recently used slot that no core runs is
  retired. The slot unit suite (`dv/unit/slots`) passes.
- Hart-local mode (the reset state) and global mode. A CTRL write that sets global mode
  first runs a flush of every entry of every core and stage, and global mode takes effect
  when that flush completes.
- RAS: error logs with first-error capture and overflow, correctable-error counters with
  thresholds, per-array error injection, a walk watchdog, and a four-entry retire list per
  array kind. Every array (L1s, slices, giant array and the three walk caches) reports a
  stuck word, and fills skip and lookups ignore a retired word. The C header is
  `sw/include/ist_regs.h`.

## Documents

`doc/interface.rst` specifies everything seen at the ports and registers, and
`doc/registers.rst` the register map. `doc/architecture.rst` explains the design,
`doc/microarchitecture.rst` fixes the channels between units, `doc/protocol_model.rst`
describes the Murphi models of the fence protocol, the slice pipeline and the VMID slots, and
`doc/design_review.rst` keeps the review table.

## Building and testing

The test command is

    make ci

which runs `make lint` (Verilator `-Wall` and slang on both builds, waivers in
`lint/verilator.vlt` and the Makefile, each with its reason), `make elab` (Yosys reads the
whole design of both builds at reduced sizes and fails on any latch, combinational loop,
undriven or multiply driven net), `make test` (every unit testbench, the reference-model
cross-check against QEMU, and the top-level tests of both builds), `make mutants` (the
one-line RTL faults of `dv/mutants.tsv`, deliberate test bugs each applied to a copy of
`rtl/` and either run against the unit test that its row names or proved equivalent to
the RTL with eqy, see "Mutants" below), and `make formal` (the SymbiYosys proofs and
their Verilator run, described below). `.ci/run` installs what these use and calls
`make ci`.

`make ci` runs `test`, `mutants`, `formal` and the six lint and elaboration jobs under
one job server of `CI_JOBS` slots (6 by default), which Verilator's generated makes
join. Every suite, build, mutant and model run prints its wall time, and `make test`
and `make mutants` also print their CPU time. Verilator's generated
makefiles compile through ccache (cache in `build/ccache`) where it is installed. The unit
benches compile each generated file on its own, and every suite, in `make test` and in a
mutant run, names the RTL by the same relative path, so the generated files that a
mutation does not change are identical to those of the unmutated build and come from the
cache.

### Failed checks and known failures

Every check of the top-level and walker testbenches has a fixed tag, and a failing check
prints a line `CHECK-FAIL <tag>: <message>` (for example `CHECK-FAIL scoreboard: ...` for
an answer that differs from the reference model). Each line of `dv/known_failures.txt`
names one failing run as `suite:test:seed` and the tag of the one check that it fails.
`scripts/test.sh` excuses such a run only when its log ends with the run's FAIL result,
every CHECK-FAIL line carries the listed tag, and their number equals the error count of
the result line. A listed run that fails another check, or stops on an assertion, a crash
or a time-out, fails `make test`. A listed run that passes is reported as passing.

We tried the rule on a deliberate test bug. In a copy of the RTL outside the repository,
PPN bit 30 of every slice answer was inverted where ist_slice_lookup drives its result,
the native testbench was built over that copy, and `random:1` was run. The run failed
with 126 errors, all of them `CHECK-FAIL scoreboard` lines. With the line
`top:random:1 random_answer_floor` added to the list (the check that `random:1` used to
fail), `scripts/test.sh` still failed the run, because its failing check was the
scoreboard. With the same line naming `scoreboard` instead, the run was excused, which
shows that all 126 lines were counted, 86 of them past the limit on printed messages.

### Answer floors of the random tests

Each random test checks a floor on the answers it gets, derived from its own memory model.
Sixteen walkers that read n PTEs per walk, each read taking the memory latency plus half
its extra delay plus the mean AR wait, return at most 16 T / (n t) walked answers in T
cycles. A share h of answers that needs no walk raises this to that count divided by
(1 - h), and the cores offer at most their request rates. The floor is half the lower of
the two bounds, so that a stall fails the test and a slow seed does not. No floor is
taken from a run. We count every PTE level of the table (no walk-cache credit).
The random fences of `random` and `random_fast` take their kinds from one deck that the
eight cores share, every kind once in each eight draws in an order set by the seed, so
every seed carries out every kind.

| Test | Memory | n | h | T | Floor |
|---|---|---:|---:|---:|---:|
| `random`, `fence_race` (both builds) | 40 + 0 to 120 cycles, AR ready 70% | 3.5 | 0 | 20,000 | 451 |
| `random_fast` (both builds) | 40 cycles | 3.5 | 0.5 | 4,000 | 446 |
| `two_stage_random` | 40 cycles | 9.1 | 0 | 20,000 | 258 V=1, 172 V=0 |
| `svadu_two_stage_random` | 40 cycles | 10.1 | 0 | 20,000 | 232 V=1, 154 V=0 |
| `no_aw_native` | 40 + 0 to 20 cycles, AR ready 70% | 3.5 | 0 | 20,000 | 889 |

The Sv39 and Sv48 tables of the V=0 pages give n = 3.5. A V=1 walk of the five guests of
the two-stage tests reads 15, 24, 19, 3 or 3 PTEs, and 60% of their requests are V=1. The
Svadu test adds one AtomicCompare per walk as an allowance for A/D updates. `random_fast`
takes h = 0.5 because it checks on its own that L1 hits make up at least half its
answers.

Outside CI: `make model` runs the Murphi models with rumur (the fence, slice-pipeline and
VMID slot models, 40 runs, which took 762 s and 906 s of wall time on a busy 8-CPU machine,
over the ten minutes within which it would join CI), `make campaign` runs the injection campaign of 20,000 injections in each build,
`make synth` synthesizes each unit of the native build on ASAP7 and times it at the slow
corner (it needs the OpenROAD flow's platform files in `FLOW_HOME`, and
`SYN_BUILD=full make synth` takes the full build's file list and configuration package
instead), and `make elab-full` elaborates the default sizes.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with ABC, Yices and
Boolector, OpenSTA, gcc, Python 3, and from
Debian ccache, gcc-riscv64-unknown-elf, picolibc-riscv64-unknown-elf, qemu-system-riscv
and rumur.

The requirements name Spike for the cross-check of the reference model. No package
registry that these machines reach serves Spike, so the nearest served ISA simulator,
QEMU's `qemu-system-riscv64` from Debian, stands in for it (`dv/xcheck/`).

### Formal proofs

`make formal` runs every SymbiYosys task in `formal/`, one at a time, and then a
Verilator run of the same properties. Each proved unit sits in a property module
(`formal/ist_<unit>_props.sv`) that drives it through a legal environment and keeps its
own expected state, built only from what it sees at the unit's ports. Yosys reads the
unit with the unit's own assertions left out, because its SystemVerilog front end does
not take implications, and reads the property module on its own, so the proofs see the
unit's ports only. Every property is written twice: as a one-expression assertion for
SymbiYosys, and as a concurrent assertion (with an implication where that reads
naturally) that `formal/tb_props.sv` runs in Verilator. A task passes only when
SymbiYosys reports PASS, so a time-out, an undecided proof or a tool error fails the
target.

| Unit | Properties | Sizes | Proof |
|---|---|---|---|
| ist_fifo | Count, ready and valid follow the pushes and pops, and each of two tagged entries leaves exactly once, in order, with its data. | 4 bits wide, depths 2, 3 and 4 | unbounded (abc pdr) |
| ist_rr_arb | The grant is one-hot or zero, goes only to a requester, never lapses while a request is up, and agrees with its index. A requester that keeps asking is passed over by at most N - 1 advancing grants. | N = 3, 8 and 16 | unbounded (abc pdr) |
| ist_mem | No AR or AW carries an ID whose transaction is open. AR and AW leave in acceptance order with the accepted address. Every accepted read and atomic is answered exactly once, in the cycle that the rules below give, with its walk, data, error and atomic flag. `o_busy` of a walk is high from the acceptance of its request through the cycle of its answer, at most `AMO_SLOTS` atomics are open, and one request is accepted per cycle. | full build, 4 walks, 2 atomic slots, 16 IDs, at most 3 requests open | bounded, 10 cycles (abc bmc3) |
| ist_shoot_slots | Live VMIDs are unique and a live slot keeps its VMID. Every pending sweep is as expected. A slot is mapped only when free, the lowest free one first, one per cycle. A slot is retired only by a fence of its VMID, which always retires it, or as a victim that no core runs while a port asks and no slot is free. | 2 ports, 2 slices, 32 slots | bounded, 9 cycles (smtbmc with Boolector) |
| ist_core_port_missq | An entry is offered only while allocated and not issued, to the slice of its page and to one slice at a time, so each entry has at most one probe and one result in flight. Every slice with a waiting entry is offered one, and `o_used` and `o_look_issued` follow the allocations, accepts and consumed results. | 2 slices, 4 entries, 2 contexts, no VMID slots | unbounded (abc pdr) |

The ist_mem check expects a read's answer in the cycle after its R beat. An atomic whose
R beat comes last, or together with its B, is answered in the cycle after that beat, and
one whose B comes last two cycles after the B. At most one answer is due in a cycle. The
slot check takes a slot that leaves the live set as retired, and as free from the cycle
after one in which no slice has its sweep pending and no port holds it. The miss-queue
check takes an allocation into the lowest free entry.

Cover tasks show that the bounds reach the cases of interest: an atomic answered after
its B (step 5 of 12), an ID reused after its answer (step 6), and a VMID slot retired,
swept and mapped again (step 7 of 10). The Verilator run drives all five property modules
with random stimulus for 200,000 cycles, with a reset now and then in mid-traffic. It
fails on any assertion, the units' own included, and unless each of these cases, the
arbiter's longest wait and a full miss queue sending a result back occurred. In it,
ist_mem uses all 16 IDs and its checks compare every data and address bit.

We ran each proof and the Verilator run on a copy of the RTL with one deliberate test bug
per unit, and each failed:

| Deliberate test bug | Proof | Verilator run |
|---|---|---|
| FIFO read pointer stops at a count of three | `a_first` | `a_first` |
| Arbiter mask keeps the winner | `a_bound` | `a_bound` |
| ist_mem frees an atomic's ID at its R beat | `a_busy` (step 5) | `a_amo_slots` |
| Slot table frees a slot that a port holds | `a_map_free` (step 7) | the unit's `a_free_not_held` |
| Miss queue offers issued entries again | `a_offer_waiting` | `a_offer_waiting` |

`make formal` took 2.6 minutes of wall time and 2.4 minutes of CPU time with an empty
compiler cache, on the 8-CPU machine with other builds running (load average about 13).
Its proof tasks took:

| Tasks | Wall time | CPU time of the engines |
|---|---:|---:|
| ist_core_port_missq proof and cover | 4 s and 3 s | 2 s and 2 s |
| ist_fifo proofs at three depths and cover | 6 s and 1 s | 3 s and 0 s |
| ist_rr_arb proofs at three sizes and cover | 6 s and 1 s | 2 s and 0 s |
| ist_mem bounded proof and cover | 40 s and 3 s | 37 s and 2 s |
| ist_shoot_slots bounded proof and cover | 59 s and 28 s | 56 s and 25 s |

The Verilator build and run took the rest. abc pdr did not finish the miss-queue proof at
8 slices, 16 entries and 4 contexts within 400 s.

### CI time

A clean clone of this release ran `.ci/run` with an empty HOME in 28 minutes (1,685 s) on
an 8-CPU machine whose packages were already installed and which ran nothing else.
`make test` took 1,679 s (7,505 s of CPU time) beside `make mutants` (1,237 s, 4,457 s of
CPU time), `make formal` and the lint and elaboration jobs. A machine that must first
install the packages adds the download and installation time.

| Suite inside `make test` | Wall time |
|---|---:|
| Native top-level suite (build 995 s, then 87 runs) | 1,562 s |
| Full top-level suite (build 796 s, then 70 runs) | 1,643 s |
| Walker unit suite | 1,309 s |
| Walk-cache unit suite | 598 s |
| Router unit suite | 545 s |
| Slice unit suite | 255 s |
| Other unit suites and the QEMU cross-check | 21 s to 219 s each |

Each top-level suite ends by printing its ten longest runs. Outside CI, with three runs
at a time on a quiet machine, the native tests took 334 s of wall time (the three
`campaign` seeds 100 s to 128 s each) and the full-build tests 420 s (`campaign` 253 s,
`r6_vmid_flip` 144 s).

The top-level testbench keeps its helpers and tests as methods of classes, one class for
each test file, and the walker and walk-cache benches keep theirs as static methods of a
class. Verilator compiles every method as a C++ function of its own. With module tasks it
inlined every task into its caller, so each top-level test had become one generated
function of up to 94,000 lines. We measured the top-level builds
(`BUILD_ONLY=1 dv/run_top.sh` and `BUILD_ONLY=1 dv/run_top_full.sh`) before and after the
change, with other builds running:

| Build | Wall time | CPU time | Largest generated file | Peak memory | Load average |
|---|---:|---:|---:|---:|---:|
| Native, tasks inlined | 10.4 min | 26.5 min | 94,162 lines | 6.4 GB | about 5 |
| Native, class methods | 4.8 min | 10.0 min | 15,048 lines | 5.6 GB | 6 to 13 |
| Full, tasks inlined | 11.1 min | 28.2 min | 94,163 lines | 6.7 GB | about 5 |
| Full, class methods | 8.5 min | 12.2 min | 15,048 lines | 5.9 GB | 9 to 17 |

On the same seeds both default lists gave the same results with both testbenches. The
walker and walk-cache suites also kept their pass and fail lists, and their builds went
from 608 s to 323 s and from 254 s to 144 s of wall time. Inside CI the top-level builds
take longer (about 14 minutes), because `CI_JOBS` bounds the C++ compilations of every
build and mutant together.

### Mutants

Each row of `dv/mutants.tsv` gives a file and line, whether the line is control or data
logic, the old and new text, the test that runs against the mutated copy, and the row's
status. `scripts/mutants.py draw` draws the lines with shuf and picks each fault from a
fixed list of operators. A row leaves the table only when its copy does not build or its
line is gone, and later draws only add rows. `make mutants` runs every row of the table,
three at a time (`MUTANT_JOBS`).

| Status | Meaning | Outcome that `make mutants` requires |
|---|---|---|
| `killed` | a unit test fails on the mutated copy | the named test fails |
| `proven` | the mutated copy is equivalent to the RTL | the eqy proof that the row names passes |
| `waived` | equivalent by argument, at most two rows | the named suite passes |
| `survived` | known survivor, listed in the known issues below | the named suite passes |

Every other outcome is a failure and fails the run: a `killed` row that survives, a copy
that does not build, a proof that fails or stays undecided, a missing tool, a time-out, or
a test name that the suite does not have. A failing test that the unmutated suite also
fails, listed in `dv/known_failures.txt`, kills nothing. The run prints a line for each row
and ends with the count of every outcome. On this release it ends with
`mutants: 51 killed, 1 proven, 2 waived, 0 known survivors, 0 failures`.

A killed row names the run that killed it in the form that its suite's `TESTS` variable
takes (`slice:vmid_fence`, `router:full_random_seed1`, `walker:native_fence_seed1`), so its
mutant builds only the bench and size that the run needs and runs nothing else. Every unit
suite takes `TESTS`. `scripts/mutants.py run --record` writes the run that killed a row
into each killed row that names a whole suite (`slice:all`). Row 36 was narrowed by hand
to `mem:random_fast`, the first test of the memory bench, because its fault trips an
assertion that stops the native simulation before any test reports. The two waived rows
keep their whole suites, because they must pass all of it.

We measured `make mutants` alone on the 8-CPU machine, each time with an empty compiler
cache, as in a clean clone, while other work kept the machine busy. The first run is the
release before this change, in which 23 rows named whole suites and only the walker,
walk-cache, core port and RAS suites took `TESTS`. CPU time is that of the whole command,
children included. A mutant test that the runner stops at its first failure is killed
with its process group, so its last seconds of simulation may be missing from both
figures.

| `make mutants` | Rows | Wall time | CPU time | Load average during the run |
|---|---:|---:|---:|---:|
| 23 rows on whole suites | 48 | 1,737 s | 5,580 s | 17 to 36 |
| Every killed row narrowed to its run | 50 | 1,234 s | 4,060 s | 7 to 24 |

The slice rows used to take about 250 s each in CI, nearly all of it in the slice bench's
build, which put the whole testbench into a few large functions compiled at `-O1`. The
slice, slot and RAS benches now compile unoptimized in small files, as the port bench
does: a slice bench build for one test took 30 s of wall time (76 s of CPU) where it had
taken 220 s (258 s), and the whole slice suite 111 s of wall time instead of 442 s to
524 s in CI. The router bench runs long simulations and was slower that way (428 s of
CPU against 331 s), so it keeps its flags.

A proof reads the RTL as `gold/` and the mutated copy as `gate/` with Yosys's
`read_slang`, and eqy proves every partition by SAT induction. Row 25 is proved by
`dv/equiv/pmp_mode_default.eqy` on ist_pmp at its default sizes (eight cores and sixteen
PMP entries, which both builds share). Its fault changes the `default` branch of the PMP
mode case, which the four values of the two-bit mode never reach. The same script fails,
as it should, on a copy with the fault of row 16 instead.

Rows 51 and 52 put back the faults of rows 3 and 48, which left the table when the VMID
slots changed their lines. They were written by hand, not drawn, each with the operator of
the row that it replaces, on the line that now does that row's job. Row 51 drops the `~`
before `issued_r` in the miss queue's set of waiting entries
(`assign waiting = valid_r & ~issued_r & mapped;` in ist_core_port_missq). That line
still decides which entries may be offered to a slice, and the slots only added the
`mapped` term. The port test `hits_under_miss` kills it, as it killed row 3.

Row 52 flips the VMID flag of the slice fence's call of `ist_fence_covers` in
ist_slice_lookup, the same argument of the same call that row 48 flipped. The flag was 1
while slice words held a VMID as its slot only, and it is 0 now that they hold the whole
VMID. With it set, a fence that names a VMID also covers every guest word in slot 0,
whatever that word's VMID. The slice suite passed whole on this copy, so the slice test
`vmid_fence` was added. It fills the words of two VMIDs for one address, both in slot 0,
fences one VMID (an HFENCE.VVMA with an address, one with an ASID, and an HFENCE.GVMA
with an address) and expects the other VMID's word to hit afterwards. The interface
specification lets a fence invalidate more than it covers, so this test checks what the
microarchitecture specification promises for the slice (it invalidates the words that
`ist_fence_covers` covers), not a requirement seen at the ports.

Rows 53 to 56 were drawn with seed 5 from the VMID slot table (ist_shoot_slots), the one
unit file that had no row (`scripts/mutants.py draw --file ist_shoot_slots`), and the table
was committed before they ran. The slot suite's `alloc` kills rows 53, 54 and 56. Row 55
drops the slots that cores run or probes hold from the table's use order unless both
apply, so the victim of an exhausted table is no longer the least recently used slot. The
whole slot suite passed on it, and the new slot test `victim_order` kills it: a probe
holds one slot for a cycle and a core runs another for a cycle, and the next exhaustion
must retire the third oldest slot, not either of them.

Row 24 mutates the advance input of the walker's PMP-check arbiter, a line whose text the
walk-cache and G-cache arbiters share. When the broadcast counts moved the walker's
lines, `scripts/mutants.py relocate` placed the row on the nearest copy of that text,
the G-cache arbiter's, where the walker suite passed. The row is back on the PMP
arbiter's line and `walker:native_pmp_fair_seed1` kills it again. The runner and
`relocate` now take a moved line only when its text occurs once in the file, and leave
any other row to be placed by hand.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 miss that hits in its slice, no contention | at most 9 cycles | 9 cycles (met) | `make test` (top test `perf_latency`) |
| Eight cores missing every cycle, 4 KiB pages | at least 5 per cycle | 5.50 per cycle (met) | `make test` (top test `perf_tput_4k`) |
| Eight cores missing every cycle, 4 KiB and 2 MiB mix | at least 5 per cycle | 5.43 per cycle (met) | `make test` (top test `perf_tput_mix`) |
| Broadcast of one address, 16 walks in flight | at most 60 cycles | 18 cycles (met) | `make test` (top test `bcast_latency_addr`) |
| Broadcast of every ASID, 16 walks in flight | at most 400 cycles | 282 cycles (met) | `make test` (top test `bcast_latency_all`) |
| The same two behind a local fence | none | 272 and 525 cycles | `make test` (same tests) |
| Broadcast of one address, full build | at most 60 cycles | 22 cycles (met) | `make test` (full-build top test `bcast_latency_addr`) |
| Broadcast of every ASID, full build | at most 400 cycles | 287 cycles (met) | `make test` (full-build top test `bcast_latency_all`) |
| Broadcast of one address, full build, nested walks in flight | at most 60 cycles | 22 cycles (met) | `make test` (full-build top test `bcast_latency_nested`) |
| Broadcast of every ASID, full build, nested walks in flight | at most 400 cycles | 275 cycles (met) | `make test` (full-build top test `bcast_latency_nested`) |
| HFENCE.GVMA broadcast of one guest physical address, nested walks in flight | at most 60 cycles | 17 cycles (met) | `make test` (full-build top test `bcast_latency_gvma_addr`) |
| HFENCE.VVMA broadcast of one guest address, nested walks in flight | at most 60 cycles | 17 cycles (met) | `make test` (full-build top test `bcast_latency_vvma_addr`) |
| Broadcast of one VMID, nested walks in flight | at most 400 cycles | 17 cycles (met) | `make test` (full-build top test `bcast_latency_vmid`) |
| Walks per recovery, 2,000 injections over every array with traffic | at most 1 | 1 (met), mean 0.26 to 0.28 | `make test` (top test `campaign`, seeds 1 to 3) |
| Walks per recovery, 2,000 injections, full build | at most 1 | 1 (met), mean 0.17 | `make test` (full-build top test `campaign`, seed 1) |
| Walks per recovery, 20,000 injections, native build | at most 1 | 1 (met), mean 0.25 | `make campaign` |
| Walks per recovery, 20,000 injections, full build | at most 1 | 1 (met), mean 0.17 | `make campaign` |

Local fences, from acceptance to done with sixteen walks in flight, worst of the samples
(reported, no target, `make test`, top test `local_fence_latency` of each build):

| Fence | Native build | Full build |
|---|---:|---:|
| SFENCE.VMA, no operands | 278 | 274 |
| SFENCE.VMA, address | 17 | 21 |
| SFENCE.VMA, ASID | 283 | 276 |
| SFENCE.VMA, address and ASID | 17 | 21 |
| HFENCE.VVMA, every form | none | 16 |
| HFENCE.GVMA, no operands | none | 276 |
| HFENCE.GVMA, address without VMID | none | 277 |
| HFENCE.GVMA, VMID with or without address | none | 16 |

The figures are from the native build unless the row names the full build. In the rows
without "nested", the walks in flight are first-stage walks. The VMID row is counted
against the every-ASID target, because a VMID is a scope of that command. The campaign counts the walks of each readback
request on its own, as the interface bounds them, and sends a page's readbacks one after
the other.

Synthesis of each unit at its default sizes on ASAP7 (`make synth`: Yosys, then OpenSTA
at the slow corner with a 2.5 ns clock, data pins only, before placement):

| Unit | Cells | Flops | Cell area (µm²) | Worst slack (ps) | Worst path |
|---|---:|---:|---:|---:|---|
| ist_core_port | 122,165 | 17,052 | 17,147.0 | 191.8 | DTLB fill slot through the pseudo-LRU victim to the next fill slot |
| ist_router | 147,587 | 9,945 | 17,921.5 | 693.3 | probe valid to probe register |
| ist_slice | 40,793 | 4,923 | 5,560.7 (plus 8 macros of 256x256) | 1,067.5 | fence index to repair set |
| ist_walker | 141,216 | 13,061 | 16,956.9 | 1,099.5 | start address to requester slot state |
| ist_walk_cache | 39,772 | 4,174 | 5,666.3 | 693.8 | sweep group to entry data |
| ist_mem | 1,538 | 269 | 213.5 | 1,810.7 | ID used to ID walk |
| ist_pmp | 33,523 | 7,524 | 5,418.5 | 775.5 | request to match flags |
| ist_shoot | 15,751 | 3,271 | 2,294.3 | 1,608.6 | port done seen to completed sequence |
| ist_ras | 12,076 | 1,765 | 1,693.3 | 675.9 | error register to counter |
| ist_regs | 2,304 | 361 | 324.8 | 1,744.3 | APB address to refusal count |

The walker row is from the pipelined answer select, synthesized with the cell
libraries read simple cells first (ABC crashed on every unit with the earlier order). The
same run of the walker before that change gave 141,439 cells, 13,038 flops and -650.0 ps,
on the path from a walk's state through the 128-slot answer arbiter to the selected
slot's state. The core port row is from the current RTL, with the broadcast marks, and
the same library order. Before the marks it had 118,527 cells, 16,456 flops and 106.1 ps
(native) and 145,167 cells, 17,490 flops and 54.8 ps (full) on the same path, so the
slack of that path moves by tens of picoseconds from one synthesis to the next. The other rows are from the earlier order and have not been run
again.

The full build, every unit synthesized with the current RTL and the simple-cells-first
library order (`SYN_BUILD=full make synth`, plus `ist_shoot_slots` named on the command
line, same corner and clock):

| Unit | Cells | Flops | Cell area (µm²) | Worst slack (ps) | Worst path |
|---|---:|---:|---:|---:|---|
| ist_core_port | 148,471 | 18,086 | 20,129.0 | 126.2 | DTLB fill slot through the pseudo-LRU victim to the next fill slot |
| ist_router | 149,231 | 9,978 | 18,147.0 | 698.9 | giant-array data to its check bits |
| ist_slice | 47,365 | 5,252 | 6,315.7 (plus 8 macros of 256x256) | 701.1 | fence queue count to repair valid |
| ist_walker | 239,614 | 16,643 | 27,432.9 | 558.9 | into a requester slot's state |
| ist_walk_cache | 130,862 | 15,907 | 19,475.8 | 349.0 | GPA-to-HPA pseudo-LRU tree to entry data |
| ist_mem | 5,222 | 1,016 | 753.5 | 1,624.5 | ID used to ID error |
| ist_pmp | 33,523 | 7,524 | 5,418.5 | 775.5 | request to match flags |
| ist_shoot | 22,154 | 3,291 | 3,186.6 | 1,449.7 | into a core's fence queue count |
| ist_shoot_slots | 10,907 | 1,768 | 1,544.8 | 929.9 | victim pick mask to slot age |
| ist_ras | 18,483 | 2,247 | 2,482.5 | 721.1 | error register to error hit count |
| ist_regs | 2,709 | 396 | 384.3 | 1,761.1 | APB address to threshold |

Before the one-check L1 change a port held 145,813 generic cells and 16,130 flops before
technology mapping, and 118,208 cells and 15,935 flops after it (the mapped count of the
old port is missing because the mapper crashed on it).

## Known issues

Failing runs stay in the suites and are listed in `dv/known_failures.txt` with the tag of
the check that each one fails (see "Failed checks and known failures" above). A mutant
survivor is marked `survived` in `dv/mutants.tsv` and listed here, and none is at present.

- `dv/known_failures.txt` lists no run at present. Every run of the default lists of both
  top-level suites and of the walker suite passed on this release (native 87, full 61).
- `r6_vmid_flip` (full build) and `r6_asid_flip` (native) put a single-bit error into a
  word of the GPA-to-HPA cache, the G-stage and first-stage walk caches (the 14 VMID bits,
  at the positions that the microarchitecture gives), the giant array and the DTLB (every
  codeword bit, since the specification gives no field positions inside `ist_entry_t`).
  Neighbours whose VMID or ASID differs in one bit ask for the page before and after a
  fence of the owner's VMID or ASID, and the owner must get the new page after the fence.
  Both pass on seed 1. They have not been run against a deliberate test bug, so it is not
  shown that they catch an escape. The ITLB and the slices have no phase. The DTLB
  reports 8 errors for 14 VMID bits and 10 for 16 ASID bits, and which of its bits a
  lookup compares has not been traced. Every fence drops the flipped walk-cache and giant
  words, so the case of an entry that escapes a fence and hits once corrected shows up
  only as a correct answer.
- `bcast_answer_kept` (a covering broadcast while a request's walk is in flight, swept
  over the walk) and `bcast_answer_stream` (one core's requests under a stream of covering
  broadcasts) pass in both builds since results carry broadcast counts. Before that, 25 of
  125 native rounds took three walks, every one an unmap followed by an address command
  whose restarted walk answered after the port phase. `bcast_answer_stream` counts every
  covering command outstanding at any time during a request, which is looser than the
  interface bound, and does not see a walk cut before its leaf read.
- The rumur fence model checks the walk bound of one request (`fence_bound`) with one port
  only. The same run with two ports passed every property, liveness included, in 392 s on
  two threads, over the five minutes that `make model` allows a run, so it is not in
  `make model`. `fence_queue` runs without broadcasts, which with the counts took 750 s.
  No top-level test can hold a result inside the block long enough for its count to
  wrap, so `fence_count_wraps` is shown in the model only.
- The interface bound on answers adds one walk for each covering broadcast, so it cannot
  fail while covering broadcasts come faster than one walk, and it counts one wait for a
  walker where each reissue waits again.

- `vmid_many` (48 guests that map the same guest addresses to different host pages,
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
  taken from the answer log that `+l1_trace` prints, a perfect L1 of 32 and 48 entries
  with LRU replacement, filled at each answer and never fenced, gives 15 and 11 hits,
  and so does an L1 of unbounded size. The L1 event trace (`PLUSARGS=+l1_trace
  dv/run_top_full.sh vmid_many:1`) shows 390 V=1 fills in seed 1, L1 entries removed
  only by guest fences (never by a VMID slot retirement), and every lookup that missed
  while its L1 held the same guest page found that page only under another VMID.
- In native `random` about one translated answer in seven is an L1 hit (seed 1: 236 of
  1,586, beside 50 untranslated M-mode answers). The memory lets each core have about
  200 answers in the run, against 48 pages on each L1 side. The test's hit trace
  (printed by `random` in `make test`) sorts the 1,350 misses of seed 1 by cause: 587
  are the first answer of the page on that core and side, 266 meet an answer of the page
  still in flight (the mean latency is about 1,650 cycles), 186 follow a faulting
  answer, 311 follow a fence of the core, and none follows an eviction or has no cause.
  Each port refuses requests while its miss queue is full, as the interface
  specification states, so a core gets a request accepted only as misses leave and hits
  cannot run ahead. `random_fast`, the same traffic on 12 pages a root over a 40-cycle
  memory, gets 55% to 96% hits (seeds 1 to 10).
  The trace used to leave 40 misses of seed 1 and 46 of seed 2 without a cause. The L1
  event trace (`PLUSARGS=+l1_trace dv/run_top.sh random:1`) explains each of them, and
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
- `two_stage_random` (full build, seeds 1 to 3) and `svadu_two_stage_random` (seeds 1
  and 2) pass with their answer floors (1,391 to 1,562 and 1,328 to 1,334 answers), but
  fences still hold them back: in `two_stage_random` seed 1 the sequencer was busy in
  16,238 of 22,560 cycles, because fences without address or ASID write every slice
  word and ASID fences sweep every set.
- `bcast_random` (native seed 1 and full seed 1) retries every command that the full
  queue refuses, so it keeps the queue full of broadcasts for the whole traffic phase.
  Both runs used to fail the answer bound (`answer_bound`), with about 50 requests of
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
  build's shortcut for the H forms (done in the next cycle) has no unit test, because the
  sequencer testbench runs with the H forms enabled.
- A FORM 2 broadcast without ADDR covers the VS leaf of every two-stage translation of its
  VMID (interface specification, what a command covers), and the C model now checks
  that. The model unit cases and the top-level test `bcast_gvma_vs_leaf` (full build,
  seed 1, every core and both L1s, with and without VMID) pass. VS-stage table entries
  are not covered by FORM 2, and a FORM 2 command with ADDR covers only the G-stage
  translations of that page, which no test checks.
- Implicit VS table reads need R in the G-stage leaf whatever mstatus.MXR holds, as the
  interface specification now states, because the hypervisor chapter gives MXR to
  explicit loads only. The walker, the walker testbench's reference line and the C model
  follow this rule, and `make lint` passes with it. The top-level test `mxr_table_page`
  (full build, seed 1, X-only G leaves over leaf, level-1 and root table pages, with MXR
  set and clear) passes, as do `guest_faults`, `two_stage_smoke` and `svadu_r2_d_both`
  on the changed walker, and the walker unit suite passes with it.
- `wc_ue_shared_s1` (both builds), `wc_ue_shared_g` and `wc_ue_shared_gpa` (full build)
  put a double-bit error into a walk-cache entry that the walks of three cores share in
  global mode, in four rounds each (three pages under the entry, or one page from three
  cores). They check every answer, the UE count and log, a new read of the entry's PTE,
  at most one leaf read per request, and a clean hit on the refilled entry. All three
  pass in the full build on seed 1. In every round the three requests for one page
  shared one walk, and with three pages each walk read the entry's PTE again (three
  reads, one UE report). `wc_ue_shared_s1` also passes in the native build (seed 1).
- Results carry the broadcast count of the state they were read from (review row N6).
  The walker unit tests `answer_race` (seeds 1 to 4) and `bcast_late_port` (seeds 1 and
  2, with the port phase 20 to 320 cycles after the walk phase and answers held up to 48
  cycles on their way to the port) pass, and `fence_stream_covering` passes on seeds 1
  to 3 in both builds. On a copy of the RTL with a deliberate test bug, in which a
  restarted walk keeps the count of its first start, `answer_race` seed 1 and
  `bcast_late_port` seeds 1 and 2 fail with `answer_count_old` (2,360, 412 and 461
  answers older than their mark). On the same copy the native top-level
  `fence_stream_covering` seeds 1 to 3 and `bcast_random` seed 1 still pass, with 15, 15
  and 22 restarts against 0, 2 and 4 on the real RTL, so the top-level walk count does
  not catch this fault.
- The count compare is exact only while every result that is not too old reaches its
  port less than 24 broadcasts behind the port's count. The queues between a walk answer
  or a slice read and the port are short, so this holds by a wide margin, but it rests on
  the assertion `a_seen_window` of the port's miss queue and not on a proof. A walk that
  outlives eight broadcasts gives results that every broadcast mark drops.
- Each port keeps a broadcast mark (a six-bit count and two flags) for each of five page
  sizes in each of its sixteen miss-queue entries, 640 flops a port, and compares every
  set mark with its count when a broadcast is counted. With the marks the port
  synthesizes to 122,165 cells and 17,052 flops in the native build and 148,471 cells and
  18,086 flops in the full build (`make synth`), 3,638 and 3,304 cells and 596 flops more
  than before. The walker, slices and router with the counts have not been synthesized
  again.
- The walker testbench's cover check `bcast_drop_seen` counts misses that a broadcast
  covered instead of dropped answers, because most covered answers are now kept (full
  `nested_fence` seed 3 dropped none). The testbench also treats an address fence that
  is not canonical in a context's mode as covering nothing of that context, as the
  fence's compare of address bits 49:12 does.
- A walk that a broadcast may cover, because the command names another page in the region
  that the walk is reading, keeps running and is marked once its leaf shows that the
  command covers it. The walker test `bcast_region` (broadcasts for the page next to a hot
  page, seeds 1 and 2 pass) checks that such walks are not held back, but it has not been
  run on a copy without the rule to show that it fails there, no test covers the marking
  at the leaf, and the rumur fence model does not include the rule. A walk is still
  restarted for an ASID command when its leaf turns out to be global.
- VMID slots: a guest fence or broadcast without a VMID, and HFENCE.GVMA of a GPA for
  every VMID, still sweep every slice set (276 and 277 cycles in `local_fence_latency`).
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
  (`slots_no_fill_idle`, `slots_no_nofill`, `slots_sweep_all`) have no slot test in
  simulation yet.
- The campaign bounds the walks of each readback request, as the interface specification
  states the bound, and sends a page's two readbacks one after the other. Two misses of
  one page that meet one error can each walk once: the second waits in the walker's start
  queue and starts after the first walk has ended, or a fence of any core has closed the
  first walk to merges. The second readback of a giant or slice episode usually hits the
  L1 that the first one filled, so it rarely reads the repaired shared word again.
- The full-build campaign (`campaign:1` of the full suite, which adds the G-stage and
  GPA-to-HPA caches) runs 2,000 injections on one seed in CI. Each G-stage or GPA-to-HPA
  episode walks a guest page whose last fill of that cache is known, arms the injection
  once that read is issued and tries a new page when a fence kept the walk from filling,
  and every codeword width is taken from the interface specification. The 20,000
  injections of `make campaign` (its simulator arguments, run on this release's builds)
  pass in both builds (seed 1, about
  4,000 injections into each native array and 2,857 into each of the seven full-build
  arrays), with at most one walk per recovery.
- The campaign counts an injection that another core's fill takes, or that makes a word
  unmatchable, as not detected, and cannot tell the two apart.
- `stuck_slice_word` and `stuck_giant_word` model a stuck cell by a testbench force on
  one bit of one stored slice or giant word, with five such words in each array to fill
  its retire list and overflow it; they pass in both builds on seed 1. Verilator accepts
  a force on one bit of a variable, which the language standard does not allow (slang
  rejects it), so the testbench builds with Verilator only.
- Svadu: a store merged into a load's walk gets the entry back with D clear and walks
  again, and can be sent back more than once if it keeps merging into loads' walks. A
  compare that fails restarts the walk with no limit other than the watchdog. Updating a
  nested VS leaf adds up to five reads to the 24 of a nested walk. A G-stage leaf whose A
  was just set is not placed in the GPA-to-HPA cache. The walker's A/D unit tests are
  directed only.
- The Svadu top-level tests were run (seed 1, and seed 2 of `svadu_two_stage_random`) on
  a copy of the RTL with a deliberate test bug: the walker's ADUE functions return 0, so
  it never asks for an update and takes the Svade fault. Every one of them fails there,
  `svadu_two_stage_random` with model mismatches (299 and 134 errors) rather than only
  the answer floor that it misses on the real RTL.
  `svadu_off` passes all its Svade checks there, as it should, and fails only in its
  last part, where menvcfg.ADUE alone must give the final G leaf its D bit.
  `svadu_merged_load_store` and `svadu_no_atomic_region` also leave requests unanswered
  on that copy, because the port still treats the stage as updated and sends the store
  back to the walker again and again.
- `no_aw_native` checks an answer floor of 1,000 over 20,000 cycles; the floor was set
  after its first runs (591 answers in 5,000 cycles against a floor of 2,000), from the
  walkers' rate on its fault-heavy mix.
- Each walker answer takes one cycle more since the answer select was pipelined. The
  walker testbench's stale-answer limit and replay check read internal signals.
- No layout has been run. The native synthesis rows other than the walker's and the core
  port's date from before the library order was fixed.
- Two units are under the 375 ps of slack that we keep before placement. ist_walk_cache
  has 349.0 ps in the full build, on the GPA-to-HPA cache's pseudo-LRU victim into the
  entry data, and the core port is described below.
- ist_core_port has 191.8 ps of slack before placement in the native build and 126.2 ps
  in the full build (`make synth`), against the 375 ps that we keep on every unit, on the path from the DTLB's fill slot
  register through the pseudo-LRU victim to the next fill's slot. The L1 fill takes two
  cycles, so the victim no longer drives the entry write enables, and the victim of a
  fill is chosen with the fill ahead of it already touched in the tree. Without that
  touch, back-to-back fills kept picking the sibling of the slot being written, and
  60 fills left 10 of 16 older DTLB entries in place (`perf_latency` failed). The port
  had 190 ps before these changes. A victim select that decodes every tree path at once
  would shorten the path, and has not been tried.
- The four-entry context table refuses a request with a fifth set of root pointers until
  one of the four has no open request. `ctx_many` (both builds) checks that the port
  takes the first four contexts before any answer and never holds a fifth. The port now
  has 16,456 flops where it had 15,935 before it kept sixteen root contexts; the figure
  of the port with sixteen contexts was never measured, so the saving is not known.
- Mutant rows 39 and 40 of `dv/mutants.tsv` are waived as equivalent. Row 39 sets the
  reset value of the port's `s2_lookup_r`, which is read only together with `s2_valid_r`
  (reset to 0) and is rewritten in every cycle after reset. Row 40 sets the reset value of
  ist_shoot's `walk_seen_r`, which the idle sequencer clears in the first cycle after
  reset and which is read only in the walk phase. Neither is proved. eqy was run once on
  row 40 with `walk_seen_r` left unmatched, and the partition that holds it
  (`walk_phase_done`) fails in its base case, because eqy starts both copies from any
  state, with the matched sequencer state free, while the two agree only on the states
  that a reset leads to. Row 39 was not tried, for the same reason.
- Mutant row 24 (the walker's PMP-check arbiter never advancing its round robin) is
  killed by the walker test `pmp_fair`, which keeps the PMP check busy with sixteen walks
  on a fast in-order memory and bounds the time each walk takes to reach its leaf.
- Rows 41 to 50 of `dv/mutants.tsv` were drawn with seed 3 across the units after fence
  merging, probes during slice fences, the walker's A/D updates and ist_mem's atomics had
  landed, so the draw did not aim at those lines. None of the ten falls in ist_shoot or
  ist_mem. Rows 41 to 47, 49 and 50 are killed.
- Mutant rows 3 and 48 left `dv/mutants.tsv` when their lines changed, and rows 51 and
  52 put their faults back on the lines that now do the same jobs (see "Mutants"). The
  table holds 54 rows. Row 52 changes nothing in either shipped build. In the full build
  a fence of one VMID retires its slot and reads no slice, so the slice fence compare
  never sees a VMID, and the native build has no guest words. The slice test
  `vmid_fence` kills it on the slice alone at the native sizes, where such a fence still
  reads the slice.
- `make mutants` never runs a row's test on the unmutated RTL, so a named run that fails
  when it runs alone would count as a kill. The register bench had such a case (its first
  test releases reset for the whole list), and a test run alone there now starts with a
  reset. Each run that this release wrote into the table passed alone on the unmutated RTL
  when it was recorded, but `make test` runs the suites whole and does not check this again.
- Mutant row 49 sits in the L1 fill's overlap test, not in the lookup compare. It drops
  the first-stage mode there, so a fill under Sv48 also clears the Sv39 entry of the same
  address and ASID. The port test `mode_switch` kills it: it fills a page under Sv39,
  looks it up under Sv48 (a miss), and then expects the Sv39 entry to hit again.
- `bcast_random` and `bcast_gvma_vs_leaf` date a broadcast's completion by reading the
  sequencer's completed-sequence flop (the source of BCAST_COMPLETED) inside the design
  on every falling clock edge, not over APB.
- The model applies the NAPOT-sibling rule to first-stage NAPOT leaves only. A GPA wider
  than 56 bits is compared in its low 56 bits.
- Two injected words written one after the other into one L1 entry, with no clean lookup
  between them, are taken for a stuck entry and retire it. An L1 multiple match is
  reported with a zero syndrome.
- ist_mem allows four AtomicCompares in flight, and a fifth waits.
- `make elab` elaborates the whole design at reduced sizes (two cores, two slices, four
  entries per structure), because Yosys needs far more than ten minutes at the default
  sizes. `make elab-full` has not finished here.
- No coverage target exists yet.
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
- The rumur run `fence_queue` lets a local fence queue only behind another local fence,
  so a queued local fence that joins a broadcast is not model-checked. With that case
  the run took about 400 s on a loaded machine.
- CI took 28 minutes in the last clean-clone run, under the half hour that the
  requirements aim at once every unit runs at the top level, but far from the ten-minute
  aim for lint, test and elaboration alone. The top-level suites set it, each about 25
  minutes of wall time under CI load, half of it the build. The machine is busy for the
  whole run, so a coverage target, which would need instrumented builds of both top
  levels, does not fit beside the rest.
