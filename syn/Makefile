export FLOW_HOME ?= /opt/orfs/flow
export TMPDIR := /tmp

BUILD := $(abspath $(CURDIR)/../build/syn)
VARIANTS := clinical total_body
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
  WORK_HOME=$(BUILD)/$* VARIANT=$(VARIANT)

.PHONY: synth clean $(addprefix synth-,$(VARIANTS))
.NOTPARALLEL:

synth: $(addprefix synth-,$(VARIANTS))

synth-clinical: VARIANT := 0
synth-total_body: VARIANT := 1

# the summary is checked field by field, so a missing or unparsed report section fails the target
$(addprefix synth-,$(VARIANTS)): synth-%:
	rm -f $(BUILD)/$*/summary.txt
	$(ORFS) synth
	SYN_OUT=$(BUILD)/$* $(ORFS) RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=sta run
	@awk '$$1 ~ /^(cells|macros|area|wns|tns)$$/ && $$2 ~ /^-?[0-9.]+$$/ { value[$$1] = $$2 } \
	  $$1 == "path" && NF == 4 { paths++ } \
	  END { \
	    for (key in value) found++; \
	    if (found != 5 || paths != 10) { print "$*: summary incomplete"; exit 1 } \
	    printf "$*: %d cells (%d macros), area %.1f um2, WC setup WNS %.1f ps, TNS %.1f ps\n", \
	      value["cells"], value["macros"], value["area"], value["wns"], value["tns"] \
	  }' $(BUILD)/$*/summary.txt

clean:
	rm -rf $(BUILD)
