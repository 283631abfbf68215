[gold]
read_slang -D NDP_SMALL --top ndp_pbuf_wr_eqy gold/rtl/ndp_pkg.sv gold/rtl/if/ndp_pbuf_wr_if.sv gold/rtl/pbuf/ndp_pbuf_wr.sv formal/ndp_pbuf_wr_eqy.sv
prep -top ndp_pbuf_wr_eqy
flatten

[gate]
read_slang -D NDP_SMALL --top ndp_pbuf_wr_eqy gate/rtl/ndp_pkg.sv gate/rtl/if/ndp_pbuf_wr_if.sv gate/rtl/pbuf/ndp_pbuf_wr.sv formal/ndp_pbuf_wr_eqy.sv
prep -top ndp_pbuf_wr_eqy
flatten

# The frame report fields may differ between frames; only the qualified
# outputs are compared.
[match *]
gold-nomatch wr.done*
gold-nomatch u_wr.meta_*
gold-nomatch meta_we
gold-nomatch raw_meta_*

[collect *]
group *data

[strategy sby]
use sby
depth 4
engine smtbmc yices
