# =============================================================================
# Makefile : lint, test, elaboration and mutants
# =============================================================================

BUILD_DIR ?= build
BUILDS    := RVWMO RVTSO
FILELIST  := rtl/hw_lsu.f
export TMPDIR ?= /tmp

MM_RVWMO := 1'b0
MM_RVTSO := 1'b1

.PHONY: all lint lint-verilator lint-slang test elab mutants clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  echo "verilator lint $$b"; \
	  verilator --lint-only -Wall -Wno-MULTITOP rtl/verilator.vlt -f $(FILELIST) \
	    --top-module hw_lsu -GMemModel="$(MM_$$b)"; \
	done

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  echo "slang $$b"; \
	  slang --quiet -f $(FILELIST) --top hw_lsu -G MemModel=$$( [ $$b = RVTSO ] && echo 1 || echo 0 ); \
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
