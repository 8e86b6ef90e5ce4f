# Isiolo-TLB build and check targets

BUILD ?= build
NATIVE_F := rtl/ist_native.f
TOP := ist_top
export TMPDIR ?= /tmp

.PHONY: all ci lint lint-verilator lint-slang elab test test-unit test-top model mutants clean

all: ci

ci: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall lint/verilator.vlt -F $(NATIVE_F) --top-module $(TOP)

lint-slang:
	slang --top $(TOP) -F $(NATIVE_F) -Weverything -Wno-unused-but-set-variable --error-limit=50

elab:
	scripts/elab.sh $(NATIVE_F) $(TOP) $(BUILD)/elab

test:
	scripts/test.sh $(BUILD)

test-unit:
	scripts/test.sh $(BUILD) unit

test-top:
	scripts/test.sh $(BUILD) top

model:
	model/run.sh $(BUILD)/model

mutants:
	scripts/mutants.py run --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
