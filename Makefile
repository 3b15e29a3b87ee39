# Fireweed-DDG build and verification targets

PYTHON     ?= python3
VARIANTS   := clinical total_body
BUILD      := build
SEED       ?= 1
JOBS       ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang test elab mutants mutants-draw synth clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@for v in $(VARIANTS); do \
	  echo "verilator lint $$v"; \
	  verilator --lint-only -Wall --top-module fw_ddg rtl/lint.vlt -F rtl/fw_ddg_$$v.f || exit 1; \
	done

lint-slang:
	@for v in $(VARIANTS); do \
	  echo "slang lint $$v"; \
	  slang --quiet --top fw_ddg -Weverything -Wno-explicit-static -Wno-unused-but-set-port \
	    -F rtl/fw_ddg_$$v.f || exit 1; \
	done

test:
	$(PYTHON) dv/run_tests.py --seed $(SEED) --jobs $(JOBS)

elab:
	@for v in $(VARIANTS); do \
	  echo "yosys elab $$v"; \
	  mkdir -p $(BUILD)/elab; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$v.log -p "read_slang -DSYNTHESIS -F rtl/fw_ddg_$$v.f --top fw_ddg; script scripts/elab.ys" || exit 1; \
	done

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

synth:
	$(MAKE) -C syn synth

clean:
	rm -rf $(BUILD)
