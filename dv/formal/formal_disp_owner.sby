[options]
mode bmc
depth 39
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 params.py ndp_pkg.sv CELLS=2 CACHE_ENTRIES=8 ENGINES=2 FLOWS_MAX=32 LEN_W=3
exec -expect-return 0 -- python3 params.py ndp_disp_pkg.sv WAIT_DEPTH=2 BYTES_W=5
read_slang -D NDP_SMALL -D NDP_NARROW -D NDP_PROVE_OWNER --top ndp_disp_formal ndp_pkg.sv ndp_disp_pkg.sv ndp_hs_if.sv ndp_ptab_if.sv ndp_sctx_if.sv ndp_eng_if.sv ndp_fifo.sv ndp_ram_1r1w.sv ndp_rr_arb.sv ndp_disp.sv ndp_disp_ooo_idle.sv ndp_disp_order.sv ndp_disp_pick.sv ndp_disp_queue.sv ndp_disp_slot.sv ndp_disp_formal.sv
prep -top ndp_disp_formal
flatten
memory_map
opt_clean

[files]
params.py
ndp_disp_formal.sv
ndp_disp_ooo_idle.sv
../../rtl/ndp_pkg.sv
../../rtl/disp/ndp_disp_pkg.sv
../../rtl/if/ndp_hs_if.sv
../../rtl/if/ndp_ptab_if.sv
../../rtl/if/ndp_sctx_if.sv
../../rtl/if/ndp_eng_if.sv
../../rtl/common/ndp_fifo.sv
../../rtl/common/ndp_ram_1r1w.sv
../../rtl/common/ndp_rr_arb.sv
../../rtl/disp/ndp_disp.sv
../../rtl/disp/ndp_disp_order.sv
../../rtl/disp/ndp_disp_pick.sv
../../rtl/disp/ndp_disp_queue.sv
../../rtl/disp/ndp_disp_slot.sv
