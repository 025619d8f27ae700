# =============================================================================
# unit.mk : store queue and forwarding unit testbench build
# =============================================================================

SQ_UNIT_DIR   := $(BUILD_DIR)/unit_sq
SQ_UNIT_TB    := dv/tb/tb_sys_if.sv dv/tb/tb_pkg.sv dv/unit/sq/tb_sq_pkg.sv dv/unit/sq/tb_sq_top.sv
SQ_UNIT_DEPS  := $(addprefix $(ROOT)/,$(SQ_UNIT_TB)) $(RTL_FILES) \
                 $(wildcard unit/sq/*.svh) $(wildcard tb/*.svh) unit/sq/unit.mk

UNIT_BINS     += $(SQ_UNIT_DIR)/RVWMO/Vtb $(SQ_UNIT_DIR)/RVTSO/Vtb

# Neither unit has the MemModel parameter, so the build only selects the
# committed store buffer stand-in of the testbench
$(SQ_UNIT_DIR)/%/Vtb: $(SQ_UNIT_DEPS) $(RTL_LIST)
	@echo "verilator unit_sq $*"
	$(call model,$(SQ_UNIT_DIR)/$*,Vtb_sq_top,$(subst --top-module tb_top,--top-module tb_sq_top,$(VFLAGS)) \
	  $(RTL_WAIVE) -f rtl/hw_lsu.f -Idv/tb -Idv/unit/sq $(SQ_UNIT_TB) -GMemModel="$(MM_$*)" \
	  ,OPT_FAST=-O1 OPT_GLOBAL=-O1)
