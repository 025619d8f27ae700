# =============================================================================
# order.sby : Ordering unit head bound proof and covers
# =============================================================================

[tasks]
bound
bound_tso
cover

[options]
bound: mode prove
bound_tso: mode prove
cover: mode cover
cover: depth 20

[engines]
bound: abc pdr
bound_tso: abc pdr
cover: smtbmc yices

[script]
bound: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_order.sv --top hw_lsu_fv_order
bound_tso: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_order.sv --top hw_lsu_fv_order -G MemModel=hw_lsu_pkg::MM_RVTSO
cover: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_order.sv --top hw_lsu_fv_order
prep -top hw_lsu_fv_order

[files]
rtl ../rtl
formal/hw_lsu_fv_order.sv hw_lsu_fv_order.sv
