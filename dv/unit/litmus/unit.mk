# =============================================================================
# unit.mk : two-hart litmus testbench
# =============================================================================

LITMUS_FILES := $(addprefix unit/litmus/,litmus_pkg.sv tb_litmus.sv)
LITMUS_DEPS  := $(LITMUS_FILES) $(wildcard unit/litmus/*.svh) tb/tb_pkg.sv \
                tb/tb_protocol_checker.sv $(COVER_FILE) $(wildcard tb/*.svh)
# Two instances at -O0 simulate about 270 cycles a second, so the model code
# is compiled at -O1, which is about eight times faster for a longer build.
LITMUS_FLAGS := $(subst --top-module tb_top,--top-module tb_litmus,$(VFLAGS))

UNIT_BINS += $(BUILD_DIR)/unit_litmus/RVWMO/Vtb $(BUILD_DIR)/unit_litmus/RVTSO/Vtb

$(BUILD_DIR)/unit_litmus/%/Vtb: $(LITMUS_DEPS) $(RTL_FILES) $(RTL_LIST) Makefile unit/litmus/unit.mk
	@echo "verilator litmus $*"
	$(call model,$(BUILD_DIR)/unit_litmus/$*,Vtb_litmus,$(LITMUS_FLAGS) $(RTL_WAIVE) -f rtl/hw_lsu.f \
	  -Idv/tb -Idv/unit/litmus dv/tb/tb_pkg.sv $(addprefix dv/,$(LITMUS_FILES)) \
	  dv/tb/tb_protocol_checker.sv $(addprefix dv/,$(COVER_FILE)) -GMemModel="$(MM_$*)",OPT_FAST=-O1 OPT_GLOBAL=-O1)
