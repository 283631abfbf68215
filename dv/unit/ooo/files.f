// top: ndp_ooo_wrap
rtl/ndp_pkg.sv
rtl/disp/ndp_disp_pkg.sv
rtl/if/ndp_hs_if.sv
rtl/disp/ndp_disp_ooo.sv
rtl/chk/ndp_chk_start.sv
rtl/chk/ndp_disp_ooo_chk.sv
dv/unit/ooo/ndp_ooo_wrap.sv
