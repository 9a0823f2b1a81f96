rtl/pvh_pkg.sv
rtl/common/pvh_secded_pkg.sv
rtl/common/pvh_secded_enc.sv
rtl/common/pvh_secded_dec.sv
rtl/common/pvh_fifo.sv
rtl/common/pvh_arb_rr.sv
rtl/ram/pvh_ram_sp.sv
rtl/ram/pvh_ram_1r1w.sv
rtl/pvh_req_in_src.sv
rtl/pvh_req_in_pool.sv
rtl/pvh_req_in_wait.sv
rtl/pvh_req_in.sv
rtl/pvh_tt_pkg.sv
rtl/pvh_tt_alloc.sv
rtl/pvh_tt_pass.sv
rtl/pvh_tt_done.sv
rtl/pvh_tt_timeout.sv
rtl/pvh_tt.sv
rtl/pvh_dcache_tags.sv
rtl/pvh_dcache_state.sv
rtl/pvh_dcache_data.sv
rtl/pvh_dcache_fill.sv
rtl/pvh_dcache_err.sv
rtl/pvh_dcache_front.sv
rtl/pvh_dcache_check.sv
rtl/pvh_dcache_decide.sv
rtl/pvh_dcache.sv
rtl/pvh_proto.sv
rtl/pvh_dmem_addr.sv
rtl/pvh_dmem_err.sv
rtl/pvh_dmem_fill.sv
rtl/pvh_dmem_wr.sv
rtl/pvh_dmem.sv
rtl/pvh_axim_first.sv
rtl/pvh_axim_rd.sv
rtl/pvh_axim_wr.sv
rtl/pvh_axim.sv
rtl/pvh_data_in.sv
rtl/pvh_data_bank.sv
rtl/pvh_data_pipe.sv
rtl/pvh_data_send.sv
rtl/pvh_data_lw.sv
rtl/pvh_data_err.sv
rtl/pvh_data.sv
rtl/pvh_fwd_pick.sv
rtl/pvh_fwd.sv
rtl/pvh_atomic.sv
rtl/pvh_iocoh_resp.sv
rtl/pvh_iocoh.sv
rtl/pvh_ras_regs.sv
rtl/pvh_ras_maint.sv
rtl/pvh_ras_scrub.sv
rtl/pvh_ras.sv
rtl/pvh_top.sv
