# =============================================================================
# csb.sby : CSB write order, entry and bound proofs
# =============================================================================

[tasks]
wmo
tso
bound_wmo
bound_tso

[options]
wmo: mode prove
tso: mode prove
bound_wmo: mode prove
bound_tso: mode prove
bound_wmo: depth 3
bound_tso: depth 3

[engines]
wmo: abc pdr
tso: abc pdr
bound_wmo: smtbmc yices
bound_tso: smtbmc yices

[script]
wmo: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_csb.sv --top hw_lsu_fv_csb -G MemModel=hw_lsu_pkg::MM_RVWMO
bound_wmo: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_csb.sv --top hw_lsu_fv_csb -G MemModel=hw_lsu_pkg::MM_RVWMO -G CheckBound=1
tso: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_csb.sv --top hw_lsu_fv_csb -G MemModel=hw_lsu_pkg::MM_RVTSO
bound_tso: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_csb.sv --top hw_lsu_fv_csb -G MemModel=hw_lsu_pkg::MM_RVTSO -G CheckBound=1
prep -top hw_lsu_fv_csb

[files]
rtl ../rtl
formal/hw_lsu_fv_csb.sv hw_lsu_fv_csb.sv
