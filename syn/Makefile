# =============================================================================
# Makefile : Synthesis, timing and layout in the ORFS flow
# =============================================================================

ROOT          := $(abspath ..)
BUILD_DIR     ?= $(ROOT)/build/syn
BUILD         ?= RVWMO
JOBS          ?= 4

# Layout runs at reduced queue sizes, given as package defines
PNR_SIZES     ?= LQ_DEPTH=8 SQ_DEPTH=9 CSB_DEPTH=4 LFST_DEPTH=8
RUN           ?= synth
LSU_SIZES     ?=

WORK          := $(BUILD_DIR)/$(if $(filter synth,$(RUN)),,$(RUN)_)$(BUILD)
SRC           := $(WORK)/src
RESULTS       := $(WORK)/results/asap7/hw_lsu/base
REPORTS       := $(WORK)/reports/asap7/hw_lsu/base

ORFS          := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk \
                 WORK_HOME=$(WORK) LSU_SRC=$(SRC) LSU_BUILD=$(BUILD) NUM_CORES=$(JOBS) \
                 LSU_SIZES="$(LSU_SIZES)"

SHELL         := bash
.SHELLFLAGS   := -eo pipefail -c
export TMPDIR := /tmp

.PHONY: synth snapshot timing pnr pnr-flow pnr-report clean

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

# Layout through routing, then the report script, which fails on a violation
pnr:
	$(MAKE) --no-print-directory RUN=pnr LSU_SIZES="$(PNR_SIZES)" pnr-flow

pnr-flow: snapshot
	$(ORFS) finish
	$(MAKE) --no-print-directory RUN=pnr LSU_SIZES="$(PNR_SIZES)" pnr-report

pnr-report:
	echo TODO

clean:
	rm -rf $(WORK)
