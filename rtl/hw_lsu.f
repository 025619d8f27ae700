+incdir+rtl/include
rtl/hw_lsu_pkg.sv
rtl/ram/hw_ram_1rw.sv
rtl/top/hw_lsu_dispatch.sv
rtl/top/hw_lsu_csr.sv
rtl/ssp/hw_lsu_ssp.sv
rtl/lq/hw_lsu_lq.sv
rtl/sq/hw_lsu_sq.sv
rtl/sq/hw_lsu_fwd.sv
rtl/csb/hw_lsu_csb.sv
rtl/pipe/hw_lsu_ld_pipe.sv
rtl/pipe/hw_lsu_st_pipe.sv
rtl/order/hw_lsu_order.sv
rtl/hw_lsu.sv
