# =============================================================================
# Makefile : Headway-LSU top-level testbench build and regression
# =============================================================================

ROOT      := $(abspath ..)
BUILD_DIR ?= $(ROOT)/build/dv
BUILDS    := RVWMO RVTSO
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)

MM_RVWMO  := 1'b0
MM_RVTSO  := 1'b1

RTL_LIST  := $(ROOT)/rtl/hw_lsu.f
RTL_FILES := $(addprefix $(ROOT)/,$(shell grep -v '^+' $(RTL_LIST)))
RTL_WAIVE := $(wildcard $(ROOT)/rtl/*.vlt)

# Every model counts line, branch and cover property coverage, so that one
# regression gives both the test results and the coverage. The counters keep
# Verilator from splitting a few combinational blocks, which it reports as
# UNOPTFLAT. An empty COVERAGE_FLAGS in the environment builds a model without
# coverage and without the bound cover points, as the mutant runs do.
COVERAGE_FLAGS ?= --coverage-line --coverage-user -Wno-UNOPTFLAT

COVER_FILE := $(if $(COVERAGE_FLAGS),tb/tb_cover.sv)
TB_FILES   := tb/tb_pkg.sv tests/tb_test_pkg.sv tb/tb_sys_if.sv tb/tb_protocol_checker.sv \
              $(COVER_FILE) tb/tb_top.sv
TB_DEPS   := $(TB_FILES) $(wildcard tb/*.svh tests/*.svh)

# The generated C++ is large, so it is compiled without optimization, and
# with clang where there is one, which compiles it in about two thirds of the
# time that g++ takes. Clang takes coroutines from C++20 without a flag. Clang
# instantiates the templates of the precompiled header once, in the header,
# because otherwise every file spends about two seconds on them.
CLANG     := $(firstword $(foreach c,clang++ clang++-19 clang++-14,$(shell command -v $(c))))
CXX_FLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
             $(if $(CLANG),CXX=$(CLANG) CFG_CXXFLAGS_COROUTINES=-std=c++20 \
             CFG_CXXFLAGS_PCH='-c -x c++-header -fpch-instantiate-templates')

# With --x-initial unique a model starts from zeros unless it is run with
# +verilator+rand+reset+2, which run_tests.sh passes to every test. Output
# groups are off because a group joins many generated files, and one changed
# file would then recompile the whole group in a mutant build.
VFLAGS    := --main --exe --timing --assert --timescale 1ns/1ps --x-initial unique \
             --x-assign unique -j $(JOBS) --output-groups 0 --top-module tb_top -o Vtb \
             $(COVERAGE_FLAGS)

# -----------------------------------------------------------------------------
# Model build
# -----------------------------------------------------------------------------

# $(call model,MDIR,PREFIX,VERILATOR ARGUMENTS,COMPILER ARGUMENTS)
#
# Verilator writes every file on each run, so it writes into gen/ and only the
# files whose text changed are copied into the model folder. The C++ of a
# model folder seeded with another model's objects is then recompiled only
# where it differs, which is how a mutant reuses the product model.
define model
	@mkdir -p $(1)/gen
	@cd $(ROOT) && $(VERILATOR) $(3) -Mdir $(1)/gen > $(1)/build.log 2>&1 \
	  || { tail -40 $(1)/build.log; exit 1; }
	@for f in $(1)/gen/*; do cmp -s $$f $(1)/$${f##*/} || cp $$f $(1)/; done
	+@$(MAKE) -s -C $(1) -f $(2).mk $(CXX_FLAGS) $(4) >> $(1)/build.log 2>&1 \
	  || { tail -40 $(1)/build.log; exit 1; }
endef

.PHONY: build test clean

# Unit testbenches add their binaries to UNIT_BINS. A test named unit/test in
# the test list runs the binary of that unit.
UNIT_BINS :=
include $(wildcard unit/*/unit.mk)

build: $(foreach b,$(BUILDS),$(BUILD_DIR)/$(b)/Vtb) $(UNIT_BINS)

$(BUILD_DIR)/%/Vtb: $(TB_DEPS) $(RTL_FILES) $(RTL_LIST) Makefile
	@echo "verilator $*"
	$(call model,$(BUILD_DIR)/$*,Vtb_top,$(VFLAGS) $(RTL_WAIVE) -f rtl/hw_lsu.f -Idv/tb -Idv/tests \
	  $(addprefix dv/,$(TB_FILES)) -GMemModel="$(MM_$*)")

test:
	@$(MAKE) --no-print-directory -j $(JOBS) build
	@./run_tests.sh $(BUILD_DIR) tests/test_list.txt tests/known_issues.txt $(BUILDS)

clean:
	rm -rf $(BUILD_DIR)
