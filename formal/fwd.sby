# =============================================================================
# fwd.sby : Forwarding search proof, one load pipe
# =============================================================================

[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_fwd.sv --top hw_lsu_fv_fwd
prep -top hw_lsu_fv_fwd

[files]
rtl ../rtl
formal/hw_lsu_fv_fwd.sv hw_lsu_fv_fwd.sv
