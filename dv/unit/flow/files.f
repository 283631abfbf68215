// top: ndp_flow_wrap
rtl/ndp_pkg.sv
rtl/flow/ndp_flow_pkg.sv
rtl/if/ndp_axi_if.sv
rtl/if/ndp_hs_if.sv
rtl/if/ndp_sctx_if.sv
rtl/common/ndp_fifo.sv
rtl/common/ndp_ram_1r1w.sv
rtl/common/ndp_ram_dp.sv
rtl/common/ndp_ram_sp.sv
rtl/common/ndp_rr_arb.sv
rtl/flow/ndp_flow.sv
rtl/flow/ndp_flow_arrays.sv
rtl/flow/ndp_flow_hash.sv
rtl/flow/ndp_flow_issue.sv
rtl/flow/ndp_flow_mshr.sv
rtl/flow/ndp_flow_mshr_entry.sv
rtl/flow/ndp_flow_park.sv
rtl/flow/ndp_flow_read.sv
rtl/flow/ndp_flow_resolve.sv
rtl/flow/ndp_flow_store.sv
rtl/flow/ndp_flow_sweep.sv
rtl/flow/ndp_flow_tags.sv
rtl/flow/ndp_flow_update.sv
rtl/flow/ndp_flow_victim.sv
rtl/flow/ndp_flow_wb.sv
rtl/chk/ndp_chk_start.sv
rtl/chk/ndp_flow_chk.sv
dv/unit/flow/ndp_flow_wrap.sv
