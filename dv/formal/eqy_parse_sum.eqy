[gold]
read_slang --top ndp_parse_sum_eqy gold/rtl/parse/ndp_parse_sum.sv formal/ndp_parse_sum_eqy.sv
prep -top ndp_parse_sum_eqy
memory
flatten

# The mutated side is read by yosys's own frontend, which drops a write past
# the end of an unpacked array as the language requires. read_slang, with
# its out-of-range diagnostic lowered, puts that write onto element 0.
[gate]
read_verilog -sv gate/rtl/parse/ndp_parse_sum.sv formal/ndp_parse_sum_eqy.sv
prep -top ndp_parse_sum_eqy
memory
flatten

# Each tree is compared at its output alone, with its registers inside the
# partition, so the induction covers the pipeline.
[match *]
gold-nomatch u_*

[collect *]
group ip_hdr_sum
group addr_sum
group region_sum
group fix_sum
group tail_sum

[strategy sby]
use sby
depth 4
engine smtbmc yices
