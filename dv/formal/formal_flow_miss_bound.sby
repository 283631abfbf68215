[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DNDP_SMALL --unroll-limit=100000 ndp_pkg.sv ndp_flow_pkg.sv ndp_ram_1r1w.sv ndp_flow_park.sv ndp_flow_resolve.sv ndp_flow_read.sv ndp_flow_mshr_entry.sv ndp_flow_mshr.sv ndp_flow_miss_formal.sv --top ndp_flow_miss_formal
prep -top ndp_flow_miss_formal

[files]
../../rtl/ndp_pkg.sv
../../rtl/flow/ndp_flow_pkg.sv
../../rtl/common/ndp_ram_1r1w.sv
../../rtl/flow/ndp_flow_park.sv
../../rtl/flow/ndp_flow_resolve.sv
../../rtl/flow/ndp_flow_read.sv
../../rtl/flow/ndp_flow_mshr_entry.sv
../../rtl/flow/ndp_flow_mshr.sv
ndp_flow_miss_formal.sv
