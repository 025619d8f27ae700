# =============================================================================
# sq.sby : SQ entry accounting proof and covers
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_sq.sv --top hw_lsu_fv_sq
prep -top hw_lsu_fv_sq

[files]
rtl ../rtl
formal/hw_lsu_fv_sq.sv hw_lsu_fv_sq.sv
