[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D NDP_SMALL --top ndp_act_pick_formal ndp_pkg.sv ndp_hs_if.sv ndp_pbuf_rd_if.sv ndp_axis_if.sv ndp_fifo.sv ndp_rr_arb.sv ndp_ram_1r1w.sv ndp_act.sv ndp_act_alert.sv ndp_act_egress.sv ndp_act_hdr.sv ndp_act_rst.sv ndp_act_segend.sv ndp_act_pick_formal.sv
prep -top ndp_act_pick_formal
flatten

# The segment end RAM is cut, and both copies read one free word. Its
# inputs are kept, so they stay among the compared points.
cd ndp_act_pick_formal
select -assert-count 1 u_act.u_segend.u_ram.g_array.mem
select -assert-count 1 $driver$u_act.u_segend.u_ram.rdata
setattr -set keep 1 w:u_act.u_segend.u_ram.*
delete u_act.u_segend.u_ram.g_array.mem $driver$u_act.u_segend.u_ram.rdata
connect -set u_act.u_segend.u_ram.rdata ends_word
cd ..
memory_map
opt_clean

# Both copies power up with the same contents, taken as zero.
setundef -zero -init

# SECOND COPY
# The model is the same netlist with the sent flag's own logic removed and
# the flag driven by the job-taken register of the harness.
rename ndp_act_pick_formal design
copy design model
cd model
select -assert-count 1 $driver$u_act.pick_hdr_sent
delete $driver$u_act.pick_hdr_sent
connect -set u_act.pick_hdr_sent job_sent
rename u_act.pick_hdr_sent u_act.pick_hdr_sent_model
cd ..
cd design
rename u_act.pick_hdr_sent u_act.pick_hdr_sent_design
cd ..
opt_clean

# The mutant runner checks that a fault leaves this netlist as it is.
select model
write_rtlil -selected model.il
select -clear

# COMPARED POINTS
# Every signal of one name in both copies, which leaves out the sent flag.
# The model's logic reads the design's value at each point, and one
# assertion compares all points.
equiv_make design model equiv
hierarchy -top equiv
write_rtlil equiv.il
exec -expect-return 0 -- python3 equiv_assert.py equiv.il equiv
design -reset
read_rtlil equiv.il
hierarchy -top equiv
opt_clean

[files]
equiv_assert.py
ndp_act_pick_formal.sv
../../rtl/ndp_pkg.sv
../../rtl/if/ndp_hs_if.sv
../../rtl/if/ndp_pbuf_rd_if.sv
../../rtl/if/ndp_axis_if.sv
../../rtl/common/ndp_fifo.sv
../../rtl/common/ndp_rr_arb.sv
../../rtl/common/ndp_ram_1r1w.sv
../../rtl/act/ndp_act.sv
../../rtl/act/ndp_act_alert.sv
../../rtl/act/ndp_act_egress.sv
../../rtl/act/ndp_act_hdr.sv
../../rtl/act/ndp_act_rst.sv
../../rtl/act/ndp_act_segend.sv
