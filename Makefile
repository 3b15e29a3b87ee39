PYTHON     ?= python3
VARIANTS   := clinical total_body
BUILD      := build
SEED       ?= 1
JOBS       ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang test test-runner test-seeds coverage elab formal mutants synth pnr gls clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@for v in $(VARIANTS); do \
	  echo "verilator lint $$v"; \
	  verilator --lint-only -Wall --top-module fw_ddg rtl/lint.vlt -F rtl/fw_ddg_$$v.f || exit 1; \
	done

# slang runs every warning as an error except these:
#   unused-package-parameter, unused-package-typedef: package constants also serve the C header
#     check and the testbench
#   arith-op-mismatch, bitwise-op-mismatch, sign-compare: sized literal casts such as W'(1) are
#     signed in SystemVerilog, and mixing them with unsigned vectors of the same width is intended
#   sign-conversion: signed struct fields move to and from unsigned registers on purpose
#   useless-cast: width casts of integer constants are kept to document the width
#   case-enum-explicit: case statements over enums rely on their default arm
#   unused-def: fw_ram_1rw, the single-port RAM wrapper, is kept beside fw_ram_1r1w although no
#     unit of this block uses it
SLANG_WAIVE := -Wno-unused-package-parameter -Wno-unused-package-typedef -Wno-arith-op-mismatch \
  -Wno-bitwise-op-mismatch -Wno-sign-compare -Wno-sign-conversion -Wno-useless-cast \
  -Wno-case-enum-explicit -Wno-unused-def

lint-slang:
	@for v in $(VARIANTS); do \
	  echo "slang lint $$v"; \
	  slang --quiet --top fw_ddg -Weverything -Werror $(SLANG_WAIVE) -F rtl/fw_ddg_$$v.f || exit 1; \
	done

# the runner's known failure rules are checked before any suite is built
test: test-runner
	$(PYTHON) dv/run_tests.py --seed $(SEED) --stimulus-seeds --jobs $(JOBS)

test-runner:
	$(PYTHON) dv/test_known_failures.py

# the suites with stimulus seeds only, at SEED and at their own seeds
test-seeds:
	$(PYTHON) dv/run_tests.py --seed $(SEED) --stimulus-seeds --only-seeded --jobs $(JOBS)

coverage:
	$(PYTHON) scripts/coverage.py --build $(BUILD)/sim

elab:
	@for v in $(VARIANTS); do \
	  echo "yosys elab $$v"; \
	  mkdir -p $(BUILD)/elab; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$v.log -p "read_slang -DSYNTHESIS -F rtl/fw_ddg_$$v.f --top fw_ddg; script scripts/elab.ys" || exit 1; \
	done
	bash scripts/elab_bounds.sh $(BUILD)/elab/bounds

formal:
	bash formal/run.sh

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

synth:
	$(MAKE) -C syn synth

# layout of every piece, or of one by pnr-<piece>, outside CI
pnr:
	$(MAKE) -C syn pnr

pnr-%:
	$(MAKE) -C syn $@

# gate-level runs of the synthesized netlists, outside CI
GLS_NETLIST = $(BUILD)/syn/$*/results/asap7/fw_ddg/base/1_2_yosys.v
GLS_LIMIT ?= 4h

ifneq ($(and $(NETLIST),$(filter gls,$(MAKECMDGOALS))),)
$(error NETLIST names one netlist, so give it to gls-clinical or gls-total_body)
endif

gls: $(addprefix gls-,$(VARIANTS))

# timeout stops the whole process group, simulator included, if a run hangs
gls-%:
	timeout $(GLS_LIMIT) $(PYTHON) dv/gls/run_gls.py --variant $* \
	  --netlist $(or $(NETLIST),$(GLS_NETLIST)) --build $(BUILD)/gls/$* --seed $(SEED)

clean:
	rm -rf $(BUILD)
