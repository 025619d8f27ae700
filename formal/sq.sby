# =============================================================================
# sq.sby : SQ entry accounting and bound proofs and covers
# =============================================================================

[tasks]
prove
bound
cover

[options]
prove: mode prove
prove: depth 3
bound: mode prove
bound: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_sq.sv --top hw_lsu_fv_sq
cover: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_sq.sv --top hw_lsu_fv_sq
bound: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_sq.sv --top hw_lsu_fv_sq -G CheckBound=1
prep -top hw_lsu_fv_sq

[files]
rtl ../rtl
formal/hw_lsu_fv_sq.sv hw_lsu_fv_sq.sv
