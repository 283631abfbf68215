+define+NDP_MACROS
rtl/common/ndp_ram_1r1w_macro.sv
rtl/common/ndp_ram_sp_macro.sv
