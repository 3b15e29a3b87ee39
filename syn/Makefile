export FLOW_HOME ?= /opt/orfs/flow
export TMPDIR := /tmp

BUILD := $(abspath $(CURDIR)/../build/syn)
VARIANTS := clinical total_body
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk

# one module of the block, timed alone from the same config and constraints, with any further
# top parameters in PARAMS as name and value pairs (ZONES 4) and a folder of their own
UNIT ?= fw_gate_hist
VARIANT ?= 0
PARAMS ?=
empty :=
space := $(empty) $(empty)
UNIT_DIR = $(BUILD)/unit/$(UNIT)-$(VARIANT)$(if $(strip $(PARAMS)),-$(subst $(space),-,$(strip $(PARAMS))))
UNIT_PARAMS = VERILOG_TOP_PARAMS="$(strip VARIANT $(VARIANT) $(PARAMS))"

.PHONY: synth synth-unit pnr clean $(addprefix synth-,$(VARIANTS))
.NOTPARALLEL:

synth: $(addprefix synth-,$(VARIANTS))

synth-clinical: VARIANT := 0
synth-total_body: VARIANT := 1

# the summary is checked field by field, so a missing or unparsed report section fails the target
define check_summary
@awk '$$1 ~ /^(cells|macros|area|wns|tns|hold_wns|hold_violations)$$/ && $$2 ~ /^-?[0-9.]+$$/ { value[$$1] = $$2 } \
  $$1 == "path" && NF == 4 { paths++ } \
  END { \
    for (key in value) found++; \
    if (found != 7 || paths != 10) { print "$(1): summary incomplete"; exit 1 } \
    printf "$(1): %d cells (%d macros), area %.1f um2, WC setup WNS %.1f ps, TNS %.1f ps, " \
      "BC hold WNS %.1f ps, %d hold violations\n", value["cells"], value["macros"], value["area"], \
      value["wns"], value["tns"], value["hold_wns"], value["hold_violations"] \
  }' $(2)/summary.txt
endef

$(addprefix synth-,$(VARIANTS)): synth-%:
	rm -f $(BUILD)/$*/summary.txt
	$(ORFS) WORK_HOME=$(BUILD)/$* VARIANT=$(VARIANT) synth
	SYN_OUT=$(BUILD)/$* $(ORFS) WORK_HOME=$(BUILD)/$* VARIANT=$(VARIANT) \
	  RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=sta run
	$(call check_summary,$*,$(BUILD)/$*)

synth-unit:
	rm -f $(UNIT_DIR)/summary.txt
	$(ORFS) WORK_HOME=$(UNIT_DIR) DESIGN_NAME=$(UNIT) VARIANT=$(VARIANT) $(UNIT_PARAMS) synth
	SYN_OUT=$(UNIT_DIR) $(ORFS) WORK_HOME=$(UNIT_DIR) DESIGN_NAME=$(UNIT) VARIANT=$(VARIANT) \
	  $(UNIT_PARAMS) RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=sta run
	$(call check_summary,$(UNIT) variant $(VARIANT) $(PARAMS),$(UNIT_DIR))

# layout pieces, each one unit or submodule with its parameters, longest first
PNR_BUILD ?= $(abspath $(CURDIR)/../build/pnr)
PNR_CORES ?= 4
PYTHON ?= python3

PIECES := qr_ctx cond pred geom cordic_rot trace cordic_vec gate div csr codacc qrarr qr_sched \
  ingress qr_taps geom_table qr_sched4 qr_taps4 tag

# The CORDIC pipelines are laid out with the meta width of fw_qr_ctx at 4 contexts, because they
# are the hard blocks of qr_ctx. The meta word only rides along the pipeline, so every path of
# the pipeline at 16 contexts is laid out too. The two pipelines are one module, so each block
# takes a cell name of its own.
cordic_vec_UNIT := fw_qr_cordic
cordic_vec_PARAMS := VECTORING 1 META_W 17 SLOTS 2 RETIRE_LEAD 2
cordic_vec_CELL := fw_qr_cordic_vec
cordic_rot_UNIT := fw_qr_cordic
cordic_rot_PARAMS := VECTORING 0 META_W 17 SLOTS 2 RETIRE_LEAD 2
cordic_rot_CELL := fw_qr_cordic_rot
qr_sched_UNIT := fw_qr_sched
qr_sched_PARAMS := CONTEXTS 16 PAIR_SLOTS 4 ORDER_MAX 8 RET_LATENCY 32
qr_taps_UNIT := fw_qr_taps
qr_taps_PARAMS := CONTEXTS 16
geom_table_UNIT := fw_geom_table
geom_table_PARAMS := ENTRY_W 16 ENTRIES 1024 READS 4
codacc_UNIT := fw_codacc
codacc_PARAMS := VARIANT 1 ZONES 4
geom_UNIT := fw_geom
geom_PARAMS := VARIANT 1 LANES 1 NEWTON_STEPS 1
$(foreach unit,ingress div cond pred gate tag trace csr,\
  $(eval $(unit)_UNIT := fw_$(unit))$(eval $(unit)_PARAMS := VARIANT 1))

# fw_qr_ctx and fw_qrarr differ between the variants in their context count only. The contexts
# of fw_qr_ctx are laid out at the clinical count of 4 with the three pipelines as hard blocks, and
# fw_qrarr in its clinical variant with fw_qr_ctx, fw_qr_sched and fw_qr_taps at 4 contexts as hard
# blocks, since at 16 contexts fw_qr_ctx alone is 94,112 cells without its pipelines.
qr_ctx_UNIT := fw_qr_ctx
qr_ctx_PARAMS := VARIANT 0 CONTEXTS 4
qr_ctx_BLOCKS := cordic_vec cordic_rot
qr_sched4_UNIT := fw_qr_sched
qr_sched4_PARAMS := CONTEXTS 4 PAIR_SLOTS 4 ORDER_MAX 8 RET_LATENCY 32
qr_taps4_UNIT := fw_qr_taps
qr_taps4_PARAMS := CONTEXTS 4
qrarr_UNIT := fw_qrarr
qrarr_PARAMS := VARIANT 0
qrarr_BLOCKS := qr_ctx qr_sched4 qr_taps4

# ingress has 2,235 ports on 4,191 cells, so at the default utilization its die edge is too
# short to place them
ingress_UTILIZATION := 20
# At 40% the detailed router of cordic_rot did not finish its first iteration in three hours
# (2,567 violations left at 70% of it), and at 30% both CORDIC pipelines routed with M2 to M7.
# As hard blocks they route up to M5 only, two of the six layers fewer, so they are laid out at
# 22%. At 40% the detailed router of qr_taps4, whose regressor history falls under the
# register-file threshold at 4 contexts and is held in flops, left 9,924 violations after its
# first pass with M2 to M7, so as a block it is laid out at 22% too, and qr_sched4 at 30%.
cordic_vec_UTILIZATION := 22
cordic_rot_UTILIZATION := 22
qr_taps4_UTILIZATION := 22
qr_sched4_UTILIZATION := 30
# The utilization counts the hard blocks, which take about 90% of the cell and macro area of
# qr_ctx. At 60% with the default 2 um halo the macro placer put the blocks against the die edge
# and each other, and global routing ended with 7,988 overflows on M2 and M3, at the block edges
# where the pins are, so the blocks keep 12 um of channel round them and the piece takes 45%.
qr_ctx_UTILIZATION := 45
qr_ctx_MACRO_HALO := 12 12

# the hold of gate at the write-data pins of its register files, driven straight from flops,
# missed by 0.3 ps after routing with the flow's default hold repair, and by 3.0 ps with a 10 ps
# margin, so its repair keeps 30 ps from the clock tree on
gate_HOLD_MARGIN := 30

# geom_table missed hold at BC by 1.9 ps at a write-address pin of a register file, driven
# straight from a flop, after routing with the default hold repair, so it keeps the same margin
geom_table_HOLD_MARGIN := 30

# pred missed hold at BC by 4.9 ps at a read-address pin of an operand register file, driven
# straight from a flop, after routing with the default hold repair, so it keeps the same margin
pred_HOLD_MARGIN := 30

# qr_taps missed hold at BC by 0.5 ps at a read-address pin of a history register file, driven
# straight from a flop, after routing with the default hold repair, so it keeps the same margin
qr_taps_HOLD_MARGIN := 30

# qr_taps4 as a block missed hold by 14.2 ps at BC and 0.6 ps at WC at the write-data pins of its
# history register file, driven straight from flops, with the default hold repair
qr_taps4_HOLD_MARGIN := 30

# qr_ctx missed hold after routing by 23.0 ps at BC at the reset pin of a CORDIC block and by 2.7
# ps at WC at a block input driven straight from a plan register, with the default hold repair.
# Its block pins ask for up to 264 ps of hold, and a 30 ps margin already takes 3,446 buffers
# after the clock tree, so its repair keeps 50 ps to cover what routing loses.
qr_ctx_HOLD_MARGIN := 50

# A hard block routes only up to the layer of its power pins, so that the piece holding it reaches
# them from the layer above. The CORDIC pipelines and the 4-context scheduler take the platform's
# grid for a block (pins on M5) and route up to M5. The 4-context tap unit holds a register file,
# which that grid leaves unconnected, so it takes the grid of syn/pdn_holder.tcl up to M5.
# fw_qr_ctx holds the CORDIC blocks and is a block of qrarr, so it takes that grid up to M6 and
# routes up to M6, and qrarr takes it up to M7.
BLOCK_PDN := $(FLOW_HOME)/platforms/asap7/openRoad/pdn/BLOCK_grid_strategy.tcl
$(foreach piece,cordic_vec cordic_rot qr_sched4,\
  $(eval $(piece)_PDN := $(BLOCK_PDN))$(eval $(piece)_MAX_LAYER := M5))
qr_taps4_PDN := $(CURDIR)/pdn_holder.tcl
qr_taps4_PDN_TOP := M5
qr_taps4_MAX_LAYER := M5
qr_ctx_PDN := $(CURDIR)/pdn_holder.tcl
qr_ctx_PDN_TOP := M6
qr_ctx_MAX_LAYER := M6
qrarr_PDN := $(CURDIR)/pdn_holder.tcl
qrarr_PDN_TOP := M7

# A hard block is the abstract of its own piece, built first, in the cell named by _CELL or else
# by its module. The abstract is written again only after a new layout of the block, since the
# layout of every piece that holds it depends on its files.
BLOCK_PIECES := $(sort $(foreach piece,$(PIECES),$($(piece)_BLOCKS)))
cell_of = $(or $($(1)_CELL),$($(1)_UNIT))
results_of = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base
piece_args = WORK_HOME=$(PNR_BUILD)/$(1) DESIGN_NICKNAME=$(1) VERILOG_TOP_PARAMS="$($(1)_PARAMS)" \
  $(if $($(1)_PDN),PDN_TCL=$($(1)_PDN)) $(if $($(1)_PDN_TOP),FW_PDN_TOP=$($(1)_PDN_TOP)) \
  $(if $($(1)_MAX_LAYER),MAX_ROUTING_LAYER=$($(1)_MAX_LAYER)) \
  $(if $($(1)_BLOCKS),\
    HARD_BLOCKS="$(foreach block,$($(1)_BLOCKS),$(call results_of,$(block))/$(call cell_of,$(block)))" \
    HARD_BLOCK_MAP="$(foreach block,$($(1)_BLOCKS),{$(call cell_of,$(block)) $($(block)_UNIT) {$($(block)_PARAMS)}})" \
    SYNTH_BLACKBOXES="$(sort $(foreach block,$($(1)_BLOCKS),$($(block)_UNIT)))")

pnr: $(addprefix pnr-,$(PIECES))

.PHONY: $(addprefix pnr-,$(PIECES))

# A piece lays out its hard blocks first. With PNR_BLOCKS_READY=1 it takes the blocks already in
# PNR_BUILD as they are and fails when one has no abstract, so a piece whose own sources changed
# can be laid out around blocks whose sources did not, without the new checkout making the flow
# run the blocks again.
PNR_BLOCKS_READY ?=
$(if $(PNR_BLOCKS_READY),,$(foreach piece,$(PIECES),$(eval pnr-$(piece): $(addprefix pnr-,$($(piece)_BLOCKS)))))

# A block with a cell name of its own is read under its module name, which syn/hard_blocks.tcl
# changes to the cell name before the sources are saved, and the flow goes on under the cell name.
$(addprefix pnr-,$(PIECES)): pnr-%:
	@$(foreach block,$($*_BLOCKS),test -f $(call results_of,$(block))/$(call cell_of,$(block)).lef \
	  || { echo "$*: hard block $(block) has no abstract in $(PNR_BUILD)"; exit 1; };) true
	$(if $($*_CELL),$(ORFS) $(call piece_args,$*) DESIGN_NAME=$($*_UNIT) BLOCK_CELL=$($*_CELL) \
	  $(call results_of,$*)/1_1_yosys_canonicalize.rtlil)
	$(ORFS) $(call piece_args,$*) DESIGN_NAME=$(call cell_of,$*) NUM_CORES=$(PNR_CORES) \
	  $(if $($*_UTILIZATION),CORE_UTILIZATION=$($*_UTILIZATION)) \
	  $(if $($*_HOLD_MARGIN),HOLD_SLACK_MARGIN=$($*_HOLD_MARGIN)) \
	  $(if $($*_MACRO_HALO),MACRO_PLACE_HALO="$($*_MACRO_HALO)")
	rm -f $(PNR_BUILD)/$*/reports/asap7/$*/base/pnr_summary.txt
	$(ORFS) $(call piece_args,$*) DESIGN_NAME=$(call cell_of,$*) RUN_SCRIPT=$(CURDIR)/pnr_sta.tcl \
	  RUN_LOG_NAME_STEM=pnr_sta run
	$(PYTHON) ../scripts/pnr_report.py $(PNR_BUILD)/$* $*
	$(if $(filter $*,$(BLOCK_PIECES)),test $(call results_of,$*)/$(call cell_of,$*).lef \
	  -nt $(call results_of,$*)/6_final.odb || $(ORFS) $(call piece_args,$*) \
	  DESIGN_NAME=$(call cell_of,$*) generate_abstract)

# a routed piece timed again with the constraints as they now stand, without a new layout, which
# fails on a missing summary line or a negative slack of either check at either corner
.PHONY: $(addprefix retime-,$(PIECES))

$(addprefix retime-,$(PIECES)): retime-%:
	rm -f $(PNR_BUILD)/$*/reports/asap7/$*/base/retime.txt
	$(ORFS) $(call piece_args,$*) DESIGN_NAME=$(call cell_of,$*) RUN_SCRIPT=$(CURDIR)/retime.tcl \
	  RUN_LOG_NAME_STEM=retime run
	@awk '$$1 ~ /^(setup|hold)_(wc|bc)$$/ && NF == 4 && $$2 ~ /^-?[0-9]+(\.[0-9]+)?$$/ { value[$$1] = $$2 } \
	  $$1 == "port" && $$3 < 0 { print "$*: " $$2 " misses by " (-$$3) " ps"; failed = 1 } \
	  END { \
	    split("setup_wc hold_wc setup_bc hold_bc", keys, " "); \
	    for (i = 1; i <= 4; i++) if (!(keys[i] in value)) { print "$*: retime summary lacks " keys[i]; exit 1 } \
	    printf "$*: WC setup WNS %.1f ps, WC hold WNS %.1f ps, BC setup WNS %.1f ps, BC hold WNS %.1f ps\n", \
	      value["setup_wc"], value["hold_wc"], value["setup_bc"], value["hold_bc"]; \
	    for (i = 1; i <= 4; i++) if (value[keys[i]] < 0) failed = 1; \
	    if (failed) exit 1 \
	  }' $(PNR_BUILD)/$*/reports/asap7/$*/base/retime.txt

clean:
	rm -rf $(BUILD)
