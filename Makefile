# =============================================================================
# Makefile : lint, test, coverage, elaboration, mutants and models
# =============================================================================

BUILD_DIR ?= build
BUILDS    := RVWMO RVTSO
FILELIST  := rtl/hw_lsu.f
export TMPDIR ?= /tmp


.PHONY: all lint test build build-models build-plain coverage coverage-report elab formal mutants equiv \
        model synth pnr place gls clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@echo "verilator lint $*"
	@verilator --lint-only -Wall -Wno-MULTITOP rtl/lint_waivers.vlt -f $(FILELIST) \
	  --top-module hw_lsu -GMemModel=$(if $(filter RVTSO,$*),1,0)

lint-slang-%:
	@echo "slang $*"
	@slang --quiet -f $(FILELIST) --top hw_lsu -G MemModel=hw_lsu_pkg::MM_$*

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# The test models count coverage, and the mutants start from models without it
PLAIN_DIR := $(abspath $(BUILD_DIR))/dv_plain
PLAIN     := $(foreach b,$(BUILDS),$(PLAIN_DIR)/$(b)/Vtb)

build: build-models build-plain

build-models:
	$(MAKE) -C dv build BUILD_DIR=$(abspath $(BUILD_DIR))/dv

build-plain:
	$(MAKE) -C dv $(PLAIN) BUILD_DIR=$(PLAIN_DIR) COVERAGE_FLAGS=

test:
	$(MAKE) -C dv test BUILD_DIR=$(abspath $(BUILD_DIR))/dv

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------

# The report reads the data files of the last regression
coverage: test
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@scripts/coverage.sh $(BUILD_DIR)/dv $(BUILD_DIR)/coverage $(BUILDS)

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@scripts/elab.sh $* $(BUILD_DIR)/elab

# -----------------------------------------------------------------------------
# Formal proofs at small queue sizes (SymbiYosys)
# -----------------------------------------------------------------------------

formal:
	@scripts/formal.sh $(BUILD_DIR)/formal

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

# Each mutant starts from the objects of the product model of its build,
# built without coverage. The empty COVERAGE_FLAGS reaches the mutant builds
# through the environment, so that their generated files match that model's.
mutants: build-plain
	COVERAGE_FLAGS= scripts/mutants.sh run $(BUILD_DIR)/mutants $(PLAIN_DIR)

# -----------------------------------------------------------------------------
# Equivalence of MODULES with their text at revision REF, outside CI
# -----------------------------------------------------------------------------

equiv:
	@test -n "$(REF)" -a -n "$(MODULES)" || { echo "usage: make equiv REF=rev MODULES='...'"; exit 2; }
	@rm -rf $(BUILD_DIR)/equiv && mkdir -p $(BUILD_DIR)/equiv/gold
	@git archive $(REF) rtl | tar -x -C $(BUILD_DIR)/equiv/gold
	@scripts/equiv.sh $(BUILD_DIR)/equiv $(BUILD_DIR)/equiv/gold/rtl rtl $(MODULES)

# -----------------------------------------------------------------------------
# Synthesis and pre-placement timing of both builds, outside CI
# -----------------------------------------------------------------------------

synth:
	@set -e; for b in $(BUILDS); do \
	  $(MAKE) -C syn synth BUILD=$$b; \
	done

# -----------------------------------------------------------------------------
# Layout, full-size placement and gate-level runs, outside CI
# -----------------------------------------------------------------------------

pnr:
	@set -e; for b in $(BUILDS); do \
	  $(MAKE) -C syn pnr BUILD=$$b; \
	done

place:
	$(MAKE) -C syn place BUILD=RVWMO

# Every valid, ready, request, replay and busy output of the top level
GLS_CONTROLS := disp_ready_o ld_issue_ready_o st_issue_ready_o ld_wake_valid_o ld_wb_valid_o \
                ld_cancel_valid_o late_wb_valid_o st_cmpl_valid_o head_cmpl_valid_o \
                replay_valid_o head_busy_o dtlb_req_valid_o l1d_ld_req_valid_o \
                l1d_ld_tag_valid_o l1d_fill_ready_o l1d_wr_valid_o l1d_pf_valid_o \
                l1d_amo_valid_o reg_rsp_valid_o
GLS_NETLIST  ?= $(abspath $(BUILD_DIR))/syn/pnr_RVWMO/results/asap7/hw_lsu/base/1_2_yosys.v

# The RTL runs the test at the layout sizes before the netlist does
gls:
	$(MAKE) -C dv/gls reset rtl-test gate-test BUILD=RVWMO BUILD_DIR=$(abspath $(BUILD_DIR))/gls \
	  NETLIST=$(GLS_NETLIST) CONTROLS="$(GLS_CONTROLS)"

# -----------------------------------------------------------------------------
# Murphi models, run outside CI (Debian package rumur)
# -----------------------------------------------------------------------------

# State packing is off because it made the runs about six times slower. The
# liveness property replaces rumur's own deadlock check. Three threads keep
# the verifiers inside the job limit of a shared build host. Each verifier may
# use five minutes of each thread, counted in processor time so that a loaded
# host does not end a run.
RUMUR := rumur --pack-state off --deadlock-detection off --threads 3

model:
	@command -v rumur >/dev/null || { echo "rumur is not installed (apt-get install rumur)"; exit 1; }
	@mkdir -p $(BUILD_DIR)/model
	@cp model/hw_lsu_msg.m $(BUILD_DIR)/model/msg_rvwmo.m
	@sed 's/^  BUILD_TSO *: false;/  BUILD_TSO : true;/' model/hw_lsu_msg.m > $(BUILD_DIR)/model/msg_rvtso.m
	@grep -q '^  BUILD_TSO : true;' $(BUILD_DIR)/model/msg_rvtso.m
	@cp model/hw_lsu_pipe.m $(BUILD_DIR)/model/pipe.m
	@set -e; for m in msg_rvwmo msg_rvtso pipe; do \
	  $(RUMUR) -o $(BUILD_DIR)/model/$$m.c $(BUILD_DIR)/model/$$m.m; \
	  cc -O2 -mcx16 -o $(BUILD_DIR)/model/$$m $(BUILD_DIR)/model/$$m.c -lpthread; \
	  status=0; (ulimit -t 900; timeout 900 $(BUILD_DIR)/model/$$m) > $(BUILD_DIR)/model/$$m.log 2>&1 || status=$$?; \
	  echo "$$m: $$(grep -h 'states, .* rules fired in' $(BUILD_DIR)/model/$$m.log | tail -n 1)"; \
	  [ $$status -eq 0 ] && grep -q 'No error found' $(BUILD_DIR)/model/$$m.log; \
	done

clean:
	rm -rf $(BUILD_DIR)
