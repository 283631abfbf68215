[options]
mode bmc
depth 7

[engines]
smtbmc yices

[script]
read_slang -DNDP_SMALL --unroll-limit=100000 ndp_pkg.sv ndp_disp_pkg.sv ndp_hs_if.sv ndp_disp_ooo.sv ndp_disp_ooo_order_formal.sv --top ndp_disp_ooo_order_formal
prep -top ndp_disp_ooo_order_formal

[files]
../../rtl/ndp_pkg.sv
../../rtl/disp/ndp_disp_pkg.sv
../../rtl/if/ndp_hs_if.sv
../../rtl/disp/ndp_disp_ooo.sv
ndp_disp_ooo_order_formal.sv
