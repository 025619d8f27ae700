# =============================================================================
# Makefile : Synthesis and pre-placement timing in the ORFS flow
# =============================================================================

ROOT          := $(abspath ..)
BUILD_DIR     ?= $(ROOT)/build/syn
BUILD         ?= RVWMO
JOBS          ?= 4

WORK          := $(BUILD_DIR)/$(BUILD)
SRC           := $(WORK)/src
RESULTS       := $(WORK)/results/asap7/hw_lsu/base
REPORTS       := $(WORK)/reports/asap7/hw_lsu/base

ORFS          := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk \
                 WORK_HOME=$(WORK) LSU_SRC=$(SRC) LSU_BUILD=$(BUILD) NUM_CORES=$(JOBS)

SHELL         := bash
.SHELLFLAGS   := -eo pipefail -c
export TMPDIR := /tmp

.PHONY: synth snapshot timing clean

synth: snapshot
	$(ORFS) synth
	$(MAKE) --no-print-directory timing

# The RTL is copied first, so that edits made during a run do not mix into it
snapshot:
	rm -rf $(SRC)
	mkdir -p $(SRC)
	cp -r $(ROOT)/rtl $(SRC)/
	date -u '+%Y-%m-%d %H:%M:%S UTC' > $(SRC)/copied_at

timing:
	NETLIST=$(RESULTS)/1_2_yosys.v SDC_FILE=$(CURDIR)/hw_lsu.sdc \
	WC_LIB_FILES="$$($(ORFS) print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	BC_LIB_FILES="$$($(ORFS) print-BC_LIB_FILES | sed 's/^BC_LIB_FILES: //')" \
	sta -no_init -exit timing.tcl 2>&1 | tee $(REPORTS)/timing.log

clean:
	rm -rf $(WORK)
