# =============================================================================
# config.mk : ORFS design setup for Headway-LSU
# =============================================================================

SYN_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
LSU_SRC   ?= $(abspath $(SYN_DIR)/..)
LSU_BUILD ?= RVWMO
LSU_LIST  := $(LSU_SRC)/rtl/hw_lsu.f

# Queue sizes as package defines, for example LQ_DEPTH=8; none at full size
LSU_SIZES ?=

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM             = asap7
export DESIGN_NAME          = hw_lsu

export VERILOG_FILES        = $(addprefix $(LSU_SRC)/,$(shell grep -v '^+' $(LSU_LIST)))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,$(LSU_SRC)/%,$(shell grep '^+incdir+' $(LSU_LIST)))
export VERILOG_DEFINES      = -D SYNTHESIS -D HW_ASAP7_MACROS $(addprefix -D HW_LSU_,$(LSU_SIZES))
export VERILOG_TOP_PARAMS   = MemModel hw_lsu_pkg::MM_$(LSU_BUILD)
export SDC_FILE             = $(SYN_DIR)/hw_lsu.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

# The units stay separate modules, so that the report counts cells per unit.
# The slang front end names each module after its instance. The select of the
# replay request by the L1D response stays apart too, so that ABC cannot merge
# the late response into the logic before it.
LSU_UNITS := u_dispatch u_ssp u_lq u_sq u_fwd u_csb u_order u_csr \
             g_ld_pipe[0].u_ld_pipe g_ld_pipe[1].u_ld_pipe g_st_pipe[0].u_st_pipe g_st_pipe[1].u_st_pipe
unit_module = hw_lsu_$(patsubst u_%,%,$(lastword $(subst ., ,$(1))))$$hw_lsu.$(1)
export SYNTH_KEEP_MODULES    = $(foreach u,$(LSU_UNITS),$(call unit_module,$(u))) \
                               hw_onehot_mux$$hw_lsu.u_lq.u_search.u_rsp_select

# Adders go through the Kogge-Stone map of the flow. Full-adder extraction is
# left out because it is slow on a design of this size.
export ADDER_MAP_FILE        =

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# The fakeram model has one corner, so it is timed as is at both corners
export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

export ADDITIONAL_LEFS       = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS       = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO      = 2 2
export GDS_ALLOW_EMPTY       = fake.*

# -----------------------------------------------------------------------------
# Floorplan, placement and routing
# -----------------------------------------------------------------------------

# The four SSIT macros take about a fifth of the core at the layout sizes
export CORE_UTILIZATION      = 50
export CORE_ASPECT_RATIO     = 1
export CORE_MARGIN           = 2
export PLACE_DENSITY         = 0.60
export TNS_END_PERCENT       = 100
export IO_CONSTRAINTS        = $(SYN_DIR)/hw_lsu_io.tcl

# Repair aims past the limits, because detailed routing lengthens the nets
# that placement and global routing estimate
export SETUP_SLACK_MARGIN    = 50
export SLEW_MARGIN           = 20
export CAP_MARGIN            = 20
