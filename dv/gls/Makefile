# =============================================================================
# Makefile : Gate-level runs of the layout netlist
# =============================================================================

ROOT      := $(abspath ../..)
BUILD_DIR ?= $(ROOT)/build/gls
BUILD     ?= RVWMO
NETLIST   ?= $(ROOT)/build/syn/pnr_$(BUILD)/results/asap7/hw_lsu/base/1_2_yosys.v
SIZES     ?= $(shell sed -n 's/^PNR_SIZES *?= *//p' $(ROOT)/syn/Makefile)
CONTROLS  ?=
TEST      ?= smoke
SEED      ?= 11
JOBS      ?= 4
VERILATOR ?= verilator

MM_RVWMO  := 1'b0
MM_RVTSO  := 1'b1

# -----------------------------------------------------------------------------
# Cell models
# -----------------------------------------------------------------------------

CELL_DIR    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
CELL_FILES  := $(foreach g,$(CELL_GROUPS),$(wildcard $(CELL_DIR)/asap7sc7p5t_$(g)_RVT_*.v)) \
               $(wildcard $(CELL_DIR)/empty.v)
GLS_FILES   := $(CELL_FILES) fakeram7_2048x39.v

DEFINES   := $(addprefix +define+HW_LSU_,$(SIZES))

# -----------------------------------------------------------------------------
# Testbench models
# -----------------------------------------------------------------------------

# The RTL model at the layout sizes is the reference for the netlist model
TB_FILES  := dv/tb/tb_pkg.sv dv/tests/tb_test_pkg.sv dv/tb/tb_sys_if.sv \
             dv/tb/tb_protocol_checker.sv dv/tb/tb_top.sv
VFLAGS    := --main --exe --timing --assert --timescale 1ns/1ps --x-initial unique \
             --x-assign unique -j $(JOBS) --top-module tb_top -o Vtb \
             -Idv/tb -Idv/tests +incdir+rtl/include $(DEFINES) -GMemModel="$(MM_$(BUILD))"
CLANG     := $(firstword $(foreach c,clang++ clang++-19 clang++-14,$(shell command -v $(c))))
CXX_FLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
             $(if $(CLANG),CXX=$(CLANG) CFG_CXXFLAGS_COROUTINES=-std=c++20)
TIMEOUT   ?= 3600

# The cell models carry specify blocks and their own timescale
GATE_WAIVE := -Wno-SPECIFYIGN -Wno-TIMESCALEMOD

RTL_MODEL  := $(BUILD_DIR)/rtl_$(BUILD)/Vtb
GATE_MODEL := $(BUILD_DIR)/gate_$(BUILD)/Vtb

.PHONY: all inputs reset rtl-test gate-test clean

all: reset rtl-test gate-test

inputs:
	@test -f "$(NETLIST)" || { echo "netlist missing: $(NETLIST)"; exit 1; }
	@test -n "$(SIZES)" || { echo "no layout sizes"; exit 1; }
	@for g in $(CELL_GROUPS); do \
	  ls $(CELL_DIR)/asap7sc7p5t_$${g}_RVT_*.v > /dev/null 2>&1 \
	    || { echo "cell model missing: $$g"; exit 1; }; \
	done
	@test -f $(CELL_DIR)/empty.v || { echo "cell model missing: empty.v"; exit 1; }

# -----------------------------------------------------------------------------
# Reset from unknown flops (Icarus)
# -----------------------------------------------------------------------------

reset: inputs
	@test -n "$(CONTROLS)" || { echo "no control outputs listed"; exit 1; }
	@mkdir -p $(BUILD_DIR)/reset
	@for port in $(CONTROLS); do \
	  echo "      \`CHECK_KNOWN($$port, \"$$port\")"; \
	done > $(BUILD_DIR)/reset/gls_controls.vh
	iverilog -g2012 -o $(BUILD_DIR)/reset/sim -s gls_reset_tb -I $(BUILD_DIR)/reset \
	  gls_reset_tb.v $(NETLIST) $(GLS_FILES) > $(BUILD_DIR)/reset/build.log 2>&1 \
	  || { grep -v -i warning $(BUILD_DIR)/reset/build.log | tail -20; exit 1; }
	vvp -n $(BUILD_DIR)/reset/sim > $(BUILD_DIR)/reset/sim.log 2>&1 \
	  || { tail -20 $(BUILD_DIR)/reset/sim.log; exit 1; }
	@grep -v '^VCD\|\$$finish' $(BUILD_DIR)/reset/sim.log | tail -40
	@grep -q '^PASS gls_reset' $(BUILD_DIR)/reset/sim.log

# -----------------------------------------------------------------------------
# One top-level test on the RTL and on the netlist (Verilator)
# -----------------------------------------------------------------------------

# $(call model,MDIR,VERILATOR ARGUMENTS)
define model
	@mkdir -p $(1)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(2) -Mdir $(1) > $(1)/build.log 2>&1 \
	  || { tail -40 $(1)/build.log; exit 1; }
	$(MAKE) -s -C $(1) -j $(JOBS) -f Vtb_top.mk $(CXX_FLAGS) >> $(1)/build.log 2>&1 \
	  || { tail -40 $(1)/build.log; exit 1; }
	touch $(1)/Vtb
endef

# The sizes live in the syn Makefile, so a change there builds both models again
TB_DEPS   := $(addprefix $(ROOT)/,$(TB_FILES)) $(wildcard $(ROOT)/dv/tb/*.svh $(ROOT)/dv/tests/*.svh) \
             $(ROOT)/rtl/hw_lsu_pkg.sv $(ROOT)/syn/Makefile Makefile
RTL_DEPS  := $(ROOT)/rtl/hw_lsu.f $(addprefix $(ROOT)/,$(shell grep -v '^+' $(ROOT)/rtl/hw_lsu.f))

# Verilator takes its own flop models, and the platform's for every other cell
GATE_CELLS := $(filter-out $(wildcard $(CELL_DIR)/asap7sc7p5t_SEQ_RVT_*.v),$(CELL_FILES)) \
              $(addprefix $(CURDIR)/,asap7_seq_cells.v fakeram7_2048x39.v)

$(RTL_MODEL): $(TB_DEPS) $(RTL_DEPS)
	$(call model,$(@D),-Wno-UNOPTFLAT $(wildcard $(ROOT)/rtl/*.vlt) -f rtl/hw_lsu.f $(TB_FILES))

# The package gives the testbench its types and sizes, and the netlist the DUT
$(GATE_MODEL): $(TB_DEPS) $(GATE_CELLS) $(NETLIST) | inputs
	$(call model,$(@D),+define+HW_LSU_GLS $(GATE_WAIVE) rtl/hw_lsu_pkg.sv $(TB_FILES) \
	  $(NETLIST) $(GATE_CELLS))

# $(call run,MODEL,NAME)
define run
	timeout $(TIMEOUT) $(1) +TEST=$(TEST) +SEED=$(SEED) > $(BUILD_DIR)/$(2).log 2>&1 || true
	@grep -E '^(PASS|FAIL|%Error)' $(BUILD_DIR)/$(2).log | head -5
	@grep -q '^PASS $(TEST) $(BUILD)' $(BUILD_DIR)/$(2).log
endef

rtl-test: $(RTL_MODEL)
	$(call run,$(RTL_MODEL),rtl_$(BUILD)_$(TEST))

gate-test: inputs $(GATE_MODEL)
	$(call run,$(GATE_MODEL),gate_$(BUILD)_$(TEST))

clean:
	rm -rf $(BUILD_DIR)
