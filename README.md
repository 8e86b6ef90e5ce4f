# Isiolo-TLB

Isiolo-TLB is the address-translation subsystem of an eight-core RV64 cluster: private
L1 instruction and data TLBs per core, a shared L2 TLB in eight slices, sixteen page-table
walkers with a walk cache, a fence engine, error logging and injection, and an APB4
register file. It is written in SystemVerilog. This release is the native build (one
stage of translation, Sv39 and Sv48, Svade); the full build with two-stage translation is
not built yet.

```
 core[0..7] --> ist_core_port[0..7] --probe--> ist_router --------> ist_slice[0..7] --miss--> ist_walker <--> ist_walk_cache
   ^   (ITLB 32, DTLB 48,      ^       (iSLIP allocator,             |                          |   ^
   |    miss queue 16)         |        1G/512G giant array,         |      fill                v   |
   +------ response -----------+------- response crossbar) <--- hit -+  <--------------- ist_pmp, ist_mem --> AXI4 master
 APB4 --> ist_regs <--> ist_ras (logs, counters, injection, watchdog)     ist_shoot (fences, three ordered phases)
```

## Features that work in this release

- Sv39 and Sv48 translation with 4 KiB, 2 MiB, 1 GiB and 512 GiB pages and Svnapot
  64 KiB pages, Svpbmt pass-through with PBMTE, SUM and MXR, canonical-address checks,
  every page-fault cause of the privileged specification and Svade faults on clear A and D.
- L1 ITLB and DTLB per core (fully associative, tree pseudo-LRU, SEC-DED check bits used
  for detection), hits answered two cycles after acceptance, hits under misses from a
  16-entry miss queue.
- Eight L2 slices of 8 ways by 256 sets in single-port RAM wrappers, with two way groups so
  that the 4 KiB and 2 MiB probes of one address are read in the same cycle, a three-stage
  lookup pipeline, SEC-DED with correction and scrub, and a 16-entry giant-page array.
- Sixteen walkers sharing one step pipeline, a 128-slot requester table that merges misses
  to one page, a first-stage non-leaf walk cache with SEC-DED, PMP and PMA checks of every
  page-table read, and an AXI4 master with sixteen IDs and out-of-order responses.
- Local SFENCE.VMA in its four forms, the Svinval forms, and the three-phase fence order
  (walks, then shared arrays, then ports).
- Hart-local mode (the reset state) and global mode.
- Error logs, correctable-error counters and thresholds, per-array error injection and a
  walk watchdog, behind an APB4 register file. The C header is `sw/include/ist_regs.h`.

## Documents

`doc/interface.rst` specifies everything seen at the ports and registers.
`doc/architecture.rst` explains the design, `doc/microarchitecture.rst` fixes the
channels between units, `doc/protocol_model.rst` describes the Murphi models of the fence
protocol and the slice pipeline, and `doc/design_review.rst` keeps the review table.

## Building and testing

The test command is

    make ci

which runs `make lint` (Verilator `-Wall` and slang on the native build, waivers in
`lint/verilator.vlt` and the Makefile, each with its reason), `make elab` (Yosys reads the
whole design at reduced sizes and fails on any latch, combinational loop, undriven or
multiply driven net), `make test` (every unit testbench, the reference-model cross-check against QEMU and
the top-level tests) and `make mutants` (the one-line RTL faults of `dv/mutants.tsv`,
each applied to a copy of `rtl/` and run against its unit testbench, for the units
listed in `dv/mutants_units.txt`). `.ci/run` installs what these use and calls `make ci`.
`make model` runs the Murphi models with rumur outside CI. `make elab-full` elaborates the
default sizes outside CI.

Tools: Verilator 5.052, slang, Yosys with read_slang, gcc, Python 3, and from Debian
gcc-riscv64-unknown-elf, picolibc-riscv64-unknown-elf, qemu-system-riscv and rumur.

The requirements name Spike for the cross-check of the reference model. No package
registry that these machines reach serves Spike, so the nearest served ISA simulator,
QEMU's `qemu-system-riscv64` from Debian, stands in for it (`dv/xcheck/`).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 miss that hits in its slice, no contention | at most 9 cycles | 9 cycles (met) | `make test` (top test `perf_latency`) |
| Eight cores missing every cycle, 4 KiB pages | at least 5 per cycle | 4.12 per cycle (missed) | `make test` (top test `perf_tput_4k`) |
| Eight cores missing every cycle, 4 KiB and 2 MiB mix | at least 5 per cycle | 4.12 per cycle (missed) | `make test` (top test `perf_tput_mix`) |

## Known issues

Failing tests stay in the suites and are named in `dv/known_failures.txt`, so CI reports
them without failing. Mutant survivors are marked in `dv/mutants.tsv`.

- Throughput target missed: eight cores missing every cycle reach 4.12 translations per
  cycle against at least 5 (`perf_tput_4k`, `perf_tput_mix`). The cause has not been
  found yet. Suspects are the port's request ready, which counts every lookup in its
  pipeline against both the miss queue and the context slots, and the refused request
  per router response.
- Hang under fences: with random fences running, requests accepted in the first cycles
  after initialization are never answered within the 20,000-cycle bound (`random` seeds
  1 to 3, `fence_race` seeds 1 and 2), and traffic collapses while fences take 218 to 386
  cycles on average. No wrong translation was seen. The cause has not been found yet.
- The answer bound under a sustained fence rate is not specified beyond one extra walk
  per covering fence.
- Six of the 30 mutants survive their unit testbenches (rows 7, 11, 17, 22, 24 and 25 of
  `dv/mutants.tsv`): the requester-table index wrap at exactly 128, an ITLB lookup enable,
  the slice pseudo-LRU victim, the miss-queue fence-mark width for Sv48, a walker arbiter
  pointer and a PMP partial-match default. Each still needs a new test or an equivalence
  proof, and none is waived.
- The full build is not built: two-stage translation, VMIDs and VMID slots, Svadu with
  AtomicCompare, the G-stage and GPA-to-HPA caches and guest-page faults. The review
  cases on split superpages and late fills into a reused VMID slot wait for it.
- The broadcast invalidation queue, its interrupt and the 60-cycle and 400-cycle fence
  targets are not built. Their register offsets answer PSLVERR.
- The retire lists and the recovery sequencer for stuck bits are not built. The
  injection campaign of 20,000 injections and the fourth target are not run; the
  top-level tests inject into every array and 142 times under traffic.
- No coverage, formal, synthesis or place-and-route targets exist yet, and `syn/` is
  empty. No timing has been measured.
- `make elab` in CI elaborates the whole design at reduced sizes (two cores, two slices,
  four entries per structure), because Yosys needs far more than ten minutes at the
  default sizes. `make elab-full` was started here and stopped unfinished.
- The fence-stream tests of design review row R11 and several other review tests are not
  written yet; `doc/design_review.rst` marks each one.
- A NAPOT piece in another 4 KiB region of a 64 KiB page survives an address fence of one
  region. The Svnapot extension allows this, and the specification requires software to
  fence every region.
- The core's fence channel drives the request channel's ready low in the cycle a blocking
  fence is accepted, so a core model must not derive fence valid from request ready.
- The port holds request ready low whenever four lookups are in its pipeline with no free
  context slot counted, even when the requests share a context.
- CI takes about 23 minutes (measured with `.ci/run` on a clean clone) rather than ten, because the top-level Verilator
  build takes several minutes and each mutant rebuilds its unit testbench.
