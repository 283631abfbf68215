// top: ndp_scan_wrap
rtl/ndp_pkg.sv
rtl/if/ndp_eng_if.sv
rtl/if/ndp_hs_if.sv
rtl/if/ndp_pbuf_rd_if.sv
rtl/if/ndp_tab_if.sv
rtl/common/ndp_fifo.sv
rtl/common/ndp_ram_1r1w.sv
rtl/common/ndp_ram_dp.sv
rtl/common/ndp_ram_sp.sv
rtl/common/ndp_rr_arb.sv
rtl/scan/ndp_scan.sv
rtl/scan/ndp_scan_bytes.sv
rtl/scan/ndp_scan_crc.sv
rtl/scan/ndp_scan_engine.sv
rtl/scan/ndp_scan_fetch.sv
rtl/scan/ndp_scan_jobs.sv
rtl/scan/ndp_scan_resolver.sv
rtl/scan/ndp_scan_table.sv
rtl/scan/ndp_scan_verify.sv
rtl/chk/ndp_chk_start.sv
rtl/chk/ndp_scan_chk.sv
rtl/chk/ndp_scan_engine_chk.sv
dv/unit/scan/ndp_scan_wrap.sv
