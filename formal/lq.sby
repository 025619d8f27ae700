# =============================================================================
# lq.sby : LQ entry accounting and bound proofs and covers
# =============================================================================

[tasks]
prove
bound
wait
pipe
cover

[options]
prove: mode prove
prove: depth 3
bound: mode prove
bound: depth 3
wait: mode prove
wait: depth 3
pipe: mode prove
pipe: depth 8
cover: mode cover
cover: depth 20

[engines]
~pipe: smtbmc yices
pipe: smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_lq.sv --top hw_lsu_fv_lq
cover: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_lq.sv --top hw_lsu_fv_lq
bound: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_lq.sv --top hw_lsu_fv_lq -G CheckBound=1
wait: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_lq.sv --top hw_lsu_fv_lq -G CheckWait=1
pipe: read_slang -D SYNTHESIS -D HW_LSU_LQ_DEPTH=8 -D HW_LSU_SQ_DEPTH=9 -D HW_LSU_CSB_DEPTH=4 -D HW_LSU_SSIT_DEPTH=16 -D HW_LSU_LFST_DEPTH=4 -f rtl/hw_lsu.f formal/hw_lsu_fv_lq.sv --top hw_lsu_fv_lq -G CheckPipe=1
prep -top hw_lsu_fv_lq

[files]
rtl ../rtl
formal/hw_lsu_fv_lq.sv hw_lsu_fv_lq.sv
