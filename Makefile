# Isiolo-TLB build and check targets

BUILD ?= build
NATIVE_F := rtl/ist_native.f
FULL_F := rtl/ist_full.f
TOP := ist_top
export TMPDIR ?= /tmp

# Verilator's generated makefiles compile through ccache where it is installed. A mutant
# differs from the unmutated design in a few generated files, and many unit benches are
# built again unchanged in the mutant runs, so most of their objects come from the cache.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

.PHONY: all ci lint lint-verilator lint-slang elab elab-full test test-unit test-top coverage model campaign synth synth-top-small pnr netlist-test mutants formal equiv-slice clean
.PHONY: lint-verilator-native lint-verilator-full lint-slang-native lint-slang-full elab-native elab-fullbuild

all: ci

# The tests, on the instrumented builds of make coverage, and the mutants start first, and
# the six lint and elaboration runs go beside them while the top-level builds are still in
# Verilator's single-threaded conversion.
# Each one's output is printed whole when it ends, and every one runs to its end even when
# another fails. The rumur models run outside CI (make model).
#
# Verilator's generated makes join the job server of the second make, so CI_JOBS bounds
# the C++ compilations of the tests and the mutants together. Every generated make also
# runs one compilation of its own outside that bound, so the count at a time is CI_JOBS
# less the two recipes, plus one for each Verilator build in progress. With six, at most
# six top-level compilations of about 2.4 GB each run at once, beside a few smaller
# unit-bench ones (0.27 GB for the largest walker file), which keeps the total under
# about 20 GB.
CI_JOBS ?= 6
MUTANT_JOBS ?= 3
# Comma-separated rows of the mutant table to run alone (every row when empty)
MUTANT_ROWS ?=

ci:
	$(MAKE) --no-print-directory -k -j$(CI_JOBS) --output-sync=target coverage mutants formal lint elab

lint: lint-verilator lint-slang

lint-verilator: lint-verilator-native lint-verilator-full

lint-verilator-native:
	verilator --lint-only -Wall lint/verilator.vlt -F $(NATIVE_F) --top-module $(TOP)

lint-verilator-full:
	verilator --lint-only -Wall lint/verilator.vlt -F $(FULL_F) --top-module $(TOP)

lint-slang: lint-slang-native lint-slang-full

# Width casts are written for the parameters and are the same type only at the default sizes
lint-slang-native:
	slang --top $(TOP) -F $(NATIVE_F) -Wextra -Wno-useless-cast -Werror

lint-slang-full:
	slang --top $(TOP) -F $(FULL_F) -Wextra -Wno-useless-cast -Werror

# CI elaborates every unit at reduced sizes, because Yosys needs far over ten minutes
# for the default sizes; elab-full runs them outside CI
SMALL := -G NUM_CORES=2 -G NUM_SLICES=2 -G ITLB_ENTRIES=4 -G DTLB_ENTRIES=4 -G MISSQ_ENTRIES=4 \
  -G GIANT_ENTRIES=4 -G SLICE_SETS=16 -G NUM_WALKERS=4 -G WC_S1_ENTRIES=4 -G WC_G_ENTRIES=4 -G WC_GPA_ENTRIES=4

elab: elab-native elab-fullbuild

elab-native:
	scripts/elab.sh $(NATIVE_F) $(TOP) $(BUILD)/elab $(SMALL)

elab-fullbuild:
	scripts/elab.sh $(FULL_F) $(TOP) $(BUILD)/elab-fullbuild $(SMALL)

elab-full:
	scripts/elab.sh $(NATIVE_F) $(TOP) $(BUILD)/elab-full

test:
	scripts/test.sh $(BUILD)

test-unit:
	scripts/test.sh $(BUILD) unit

test-top:
	scripts/test.sh $(BUILD) top

# The suites of make test, built instrumented under $(BUILD)/cov and judged by the same
# rules, then their merged coverage against the targets and the cover points
coverage:
	@status=0; \
	COVERAGE=1 scripts/test.sh $(BUILD)/cov || status=1; \
	python3 scripts/coverage.py $(BUILD)/cov || status=1; \
	exit $$status

model:
	model/run.sh $(BUILD)/model

# The injection campaign of the fourth target in both builds, outside CI (shorter runs
# are in test-top). The full-build script takes no simulator arguments, so we build with
# it and run the campaign binary directly.
FULL_CAMPAIGN_LOG := build/top_full/logs/campaign_20000_1.log

campaign:
	@status=0; \
	PLUSARGS=+injections=20000 TIMEOUT=36000 dv/run_top.sh campaign:1 || status=1; \
	BUILD_ONLY=1 dv/run_top_full.sh >/dev/null || status=1; \
	timeout 36000 build/top_full/Vist_tb_top +test=campaign +seed=1 +verilator+seed+1 +verilator+rand+reset+2 \
	  +injections=20000 >$(FULL_CAMPAIGN_LOG) 2>&1; \
	grep -h '^FIGURE' $(FULL_CAMPAIGN_LOG); \
	if grep -q '^RESULT campaign seed 1 PASS' $(FULL_CAMPAIGN_LOG); then echo "PASS campaign:1 (full build)"; \
	else echo "FAIL campaign:1 (full build), see $(FULL_CAMPAIGN_LOG)"; status=1; fi; \
	exit $$status

# Outside CI: every unit of both builds at its default sizes on ASAP7, timed at the slow
# corner, and the top linked from every unit instance and timed across their boundaries
synth:
	@status=0; \
	SYN_BUILD=native syn/run.sh $(BUILD)/syn/native || status=1; \
	SYN_BUILD=full syn/run.sh $(BUILD)/syn/full || status=1; \
	exit $$status

# Outside CI: ist_top of each build flat at the reduced sizes of make elab, timed whole at
# the slow corner, where the default sizes do not finish on an 8-CPU, 23 GB machine
synth-top-small:
	@status=0; \
	SYN_BUILD=native SMALL_PARAMS="$(SMALL)" syn/run.sh $(BUILD)/syn/native ist_top_small || status=1; \
	SYN_BUILD=full SMALL_PARAMS="$(SMALL)" syn/run.sh $(BUILD)/syn/full ist_top_small || status=1; \
	exit $$status

# Outside CI: layout of each unit on ASAP7, the units past 40,000 cells at the reduced
# sizes of syn/pnr/config.mk, then the netlist tests. One layout runs at a time, because
# one of 60,000 cells takes 18 GB.
PNR_UNITS ?= ist_slice ist_mem ist_pmp ist_shoot ist_shoot_slots ist_ras ist_regs ist_core_port ist_router ist_walker ist_walk_cache

pnr:
	@status=0; \
	syn/pnr.sh $(BUILD)/pnr $(PNR_UNITS) || status=1; \
	python3 syn/pnr_report.py $(BUILD)/pnr $(PNR_UNITS) > $(BUILD)/pnr/report.md || status=1; \
	cat $(BUILD)/pnr/report.md; \
	dv/run_netlist.sh $(BUILD)/netlist native $(SMALL) || status=1; \
	dv/run_netlist.sh $(BUILD)/netlist full $(SMALL) || status=1; \
	exit $$status

# ist_top synthesized at the sizes of make elab: one top-level test in Verilator and a
# start from X in Icarus, in each build
netlist-test:
	@status=0; \
	dv/run_netlist.sh $(BUILD)/netlist native $(SMALL) || status=1; \
	dv/run_netlist.sh $(BUILD)/netlist full $(SMALL) || status=1; \
	exit $$status

mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) $(if $(MUTANT_ROWS),--rows $(MUTANT_ROWS))

# SymbiYosys proofs at reduced sizes, one task at a time, and the Verilator run of the
# same properties
formal:
	formal/run.sh $(BUILD)/formal

# Outside CI: the slice as split into its fence, sweep and repair units against the slice
# before the split, at the default sizes of both builds. The gold commit carries the
# global-switch fill port on the unsplit slice.
SLICE_GOLD ?= fc9a559
equiv-slice:
	scripts/equiv.sh $(SLICE_GOLD) $(BUILD)/equiv-slice dv/equiv/slice_split_full.eqy dv/equiv/slice_split_native.eqy

clean:
	rm -rf $(BUILD)
