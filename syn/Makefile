# =============================================================================
# Makefile : Synthesis, timing and layout in the ORFS flow
# =============================================================================

ROOT          := $(abspath ..)
BUILD_DIR     ?= $(ROOT)/build/syn
BUILD         ?= RVWMO
JOBS          ?= $(shell nproc)

# The detailed router's memory grows with its threads, and seven took 23.8 GB at the layout sizes
ROUTE_JOBS    ?= $(if $(filter 1 2 3,$(JOBS)),$(JOBS),4)

# Layout runs at reduced queue sizes, given as package defines
PNR_SIZES     ?= LQ_DEPTH=8 SQ_DEPTH=9 CSB_DEPTH=4 LFST_DEPTH=8
RUN           ?= synth
LSU_SIZES     ?=

WORK          := $(BUILD_DIR)/$(if $(filter synth,$(RUN)),,$(RUN)_)$(BUILD)
SRC           := $(WORK)/src
RESULTS       := $(WORK)/results/asap7/hw_lsu/base
REPORTS       := $(WORK)/reports/asap7/hw_lsu/base
LOGS          := $(WORK)/logs/asap7/hw_lsu/base

# The report script writes its log here, for example beside a layout it only reads
REPORT_DIR    ?= $(REPORTS)
SDC           ?= $(CURDIR)/hw_lsu.sdc

ORFS          := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk \
                 WORK_HOME=$(WORK) LSU_SRC=$(SRC) LSU_BUILD=$(BUILD) NUM_CORES=$(JOBS) \
                 LSU_SIZES="$(LSU_SIZES)"

SHELL         := bash
.SHELLFLAGS   := -eo pipefail -c
export TMPDIR := /tmp

.PHONY: synth snapshot timing pnr pnr-flow pnr-report place place-flow place-report \
        report clean

synth: snapshot
	$(ORFS) synth
	$(MAKE) --no-print-directory timing

# The RTL is copied first, so that edits made during a run do not mix into it
snapshot:
	rm -rf $(SRC)
	mkdir -p $(SRC)
	cp -r $(ROOT)/rtl $(SRC)/
	date -u '+%Y-%m-%d %H:%M:%S UTC' > $(SRC)/copied_at

CORNER_LIBS   = WC_LIB_FILES="$$($(ORFS) print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
                BC_LIB_FILES="$$($(ORFS) print-BC_LIB_FILES | sed 's/^BC_LIB_FILES: //')"

timing:
	NETLIST=$(RESULTS)/1_2_yosys.v SDC_FILE=$(SDC) $(CORNER_LIBS) \
	sta -no_init -exit timing.tcl 2>&1 | tee $(REPORTS)/timing.log

# Layout through routing, then the report script, which fails on a violation
pnr:
	$(MAKE) --no-print-directory RUN=pnr LSU_SIZES="$(PNR_SIZES)" pnr-flow

pnr-flow: snapshot
	$(ORFS) grt
	$(ORFS) NUM_CORES=$(ROUTE_JOBS) 5_2_route
	$(ORFS) finish
	$(MAKE) --no-print-directory RUN=pnr LSU_SIZES="$(PNR_SIZES)" pnr-report

pnr-report:
	$(MAKE) --no-print-directory RUN=pnr REPORT_MODE=layout report

# Full-size floorplan and placement, with no clock tree and no routing
place:
	$(MAKE) --no-print-directory RUN=place LSU_SIZES= place-flow

place-flow: snapshot
	$(ORFS) place
	$(MAKE) --no-print-directory RUN=place place-report

place-report:
	$(MAKE) --no-print-directory RUN=place REPORT_MODE=place report

# Reads the results, reports and logs of a finished run and fails on a violation
report:
	mkdir -p $(REPORT_DIR)
	REPORT_MODE=$(REPORT_MODE) RESULTS_DIR=$(RESULTS) REPORTS_DIR=$(REPORTS) LOG_DIR=$(LOGS) \
	SDC_FILE=$(SDC) PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 $(CORNER_LIBS) \
	openroad -no_init -no_splash -threads $(JOBS) -exit pnr_report.tcl 2>&1 \
	  | tee $(REPORT_DIR)/$(REPORT_MODE)_report.log

clean:
	rm -rf $(WORK)
