// top: ndp_layout_wrap
rtl/ndp_pkg.sv
dv/unit/layout/ndp_layout_wrap.sv
