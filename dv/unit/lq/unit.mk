# =============================================================================
# unit.mk : load queue unit testbench build
# =============================================================================

LQ_TB_DIR   := unit/lq
LQ_TB_FILES := $(LQ_TB_DIR)/tb_lq_if.sv $(LQ_TB_DIR)/tb_lq_pkg.sv $(LQ_TB_DIR)/tb_lq_top.sv
LQ_TB_DEPS  := $(LQ_TB_FILES) $(wildcard $(LQ_TB_DIR)/*.svh) $(LQ_TB_DIR)/unit.mk
LQ_RTL      := rtl/hw_lsu_pkg.sv $(filter rtl/lq/% rtl/lib/hw_find_first.sv rtl/lib/hw_issue_cap.sv rtl/lib/hw_onehot_mux.sv rtl/pipe/hw_lsu_flush_kill.sv,$(shell grep -v '^+' $(RTL_LIST)))
LQ_VFLAGS   := $(subst --top-module tb_top,--top-module tb_lq_top,$(VFLAGS))

UNIT_BINS   += $(BUILD_DIR)/unit_lq/RVWMO/Vtb $(BUILD_DIR)/unit_lq/RVTSO/Vtb

$(BUILD_DIR)/unit_lq/%/Vtb: $(LQ_TB_DEPS) $(addprefix $(ROOT)/,$(LQ_RTL)) $(RTL_LIST)
	@echo "verilator unit_lq $*"
	$(call model,$(BUILD_DIR)/unit_lq/$*,Vtb_lq_top,$(LQ_VFLAGS) $(RTL_WAIVE) +incdir+rtl/include \
	  $(LQ_RTL) -Idv/$(LQ_TB_DIR) $(addprefix dv/,$(LQ_TB_FILES)) -GMemModel="$(MM_$*)")
