+incdir+rtl/include
rtl/hw_lsu_pkg.sv
rtl/csb/hw_lsu_csb.sv
rtl/csb/hw_lsu_csb_hold.sv
rtl/csb/hw_lsu_csb_search.sv
rtl/lq/hw_lsu_lq.sv
rtl/lq/hw_lsu_lq_entry.sv
rtl/lq/hw_lsu_lq_pick.sv
rtl/lq/hw_lsu_lq_search.sv
rtl/lq/hw_lsu_lq_select.sv
rtl/lq/hw_lsu_lq_wake.sv
rtl/order/hw_lsu_order_split.sv
rtl/order/hw_lsu_order.sv
rtl/pipe/hw_lsu_dtlb_port.sv
rtl/pipe/hw_lsu_flush_kill.sv
rtl/pipe/hw_lsu_ld_pipe.sv
rtl/pipe/hw_lsu_st_pipe.sv
rtl/lib/hw_find_first.sv
rtl/lib/hw_issue_cap.sv
rtl/lib/hw_onehot_mux.sv
rtl/ram/hw_ram_1rw.sv
rtl/sq/hw_lsu_fwd.sv
rtl/sq/hw_lsu_fwd_pipe.sv
rtl/sq/hw_lsu_sq.sv
rtl/sq/hw_lsu_sq_drain.sv
rtl/sq/hw_lsu_sq_entry.sv
rtl/sq/hw_lsu_sq_pick.sv
rtl/sq/hw_lsu_sq_split.sv
rtl/ssp/hw_lsu_ssp.sv
rtl/top/hw_lsu_csr.sv
rtl/top/hw_lsu_dispatch.sv
rtl/hw_lsu.sv
