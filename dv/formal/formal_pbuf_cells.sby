[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
exec -expect-return 0 -- python3 params.py ndp_pkg.sv CELLS=4
read_slang -D NDP_SMALL --top ndp_pbuf_formal ndp_pkg.sv ndp_pbuf_wr_if.sv ndp_pbuf_rd_if.sv ndp_hs_if.sv ndp_ptab_if.sv ndp_fifo.sv ndp_ram_1r1w.sv ndp_ram_sp.sv ndp_rr_arb.sv ndp_pbuf.sv ndp_pbuf_alloc.sv ndp_pbuf_wr.sv ndp_pbuf_formal.sv
prep -top ndp_pbuf_formal
memory_map
opt_clean

[files]
params.py
ndp_pbuf_formal.sv
../../rtl/ndp_pkg.sv
../../rtl/if/ndp_pbuf_wr_if.sv
../../rtl/if/ndp_pbuf_rd_if.sv
../../rtl/if/ndp_hs_if.sv
../../rtl/if/ndp_ptab_if.sv
../../rtl/common/ndp_fifo.sv
../../rtl/common/ndp_ram_1r1w.sv
../../rtl/common/ndp_ram_sp.sv
../../rtl/common/ndp_rr_arb.sv
../../rtl/pbuf/ndp_pbuf.sv
../../rtl/pbuf/ndp_pbuf_alloc.sv
../../rtl/pbuf/ndp_pbuf_wr.sv
