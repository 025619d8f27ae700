# =============================================================================
# Makefile : lint, test, elaboration and mutants
# =============================================================================

BUILD_DIR ?= build
BUILDS    := RVWMO RVTSO
FILELIST  := rtl/hw_lsu.f
export TMPDIR ?= /tmp


.PHONY: all lint lint-verilator lint-slang test elab mutants clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  echo "verilator lint $$b"; \
	  verilator --lint-only -Wall -Wno-MULTITOP rtl/lint_waivers.vlt -f $(FILELIST) \
	    --top-module hw_lsu -GMemModel=$$( [ $$b = RVTSO ] && echo 1 || echo 0 ); \
	done

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  echo "slang $$b"; \
	  slang --quiet -f $(FILELIST) --top hw_lsu -G MemModel=hw_lsu_pkg::MM_$$b; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test:
	$(MAKE) -C dv test BUILD_DIR=$(abspath $(BUILD_DIR))/dv

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------

elab:
	@set -e; for b in $(BUILDS); do \
	  scripts/elab.sh $$b $(BUILD_DIR)/elab; \
	done

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

mutants:
	scripts/mutants.sh run $(BUILD_DIR)/mutants

clean:
	rm -rf $(BUILD_DIR)
