rtl/chk/ndp_act_chk.sv
rtl/chk/ndp_chk_hs.sv
rtl/chk/ndp_chk_start.sv
rtl/chk/ndp_common_chk.sv
rtl/chk/ndp_disp_chk.sv
rtl/chk/ndp_disp_ooo_chk.sv
rtl/chk/ndp_flow_chk.sv
rtl/chk/ndp_flow_reentry_chk.sv
rtl/chk/ndp_parse_chk.sv
rtl/chk/ndp_pbuf_chk.sv
rtl/chk/ndp_regs_chk.sv
rtl/chk/ndp_scan_chk.sv
rtl/chk/ndp_scan_engine_chk.sv
rtl/chk/ndp_tcp_chk.sv
rtl/chk/ndp_top_chk.sv
rtl/chk/ndp_top_bind.sv
