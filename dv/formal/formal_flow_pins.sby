[options]
mode bmc
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang -DNDP_SMALL --unroll-limit=100000 ndp_pkg.sv ndp_flow_pkg.sv ndp_ram_1r1w.sv ndp_flow_arrays.sv ndp_flow_issue.sv ndp_flow_victim.sv ndp_flow_update.sv ndp_flow_tags.sv ndp_flow_pin_formal.sv --top ndp_flow_pin_formal
prep -top ndp_flow_pin_formal

[files]
../../rtl/ndp_pkg.sv
../../rtl/flow/ndp_flow_pkg.sv
../../rtl/common/ndp_ram_1r1w.sv
../../rtl/flow/ndp_flow_arrays.sv
../../rtl/flow/ndp_flow_issue.sv
../../rtl/flow/ndp_flow_victim.sv
../../rtl/flow/ndp_flow_update.sv
../../rtl/flow/ndp_flow_tags.sv
ndp_flow_pin_formal.sv
