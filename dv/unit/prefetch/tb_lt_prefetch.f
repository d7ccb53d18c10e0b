+incdir+rtl/include
rtl/common/lt_rr_arb.v
rtl/cluster/lt_prefetch_stream.v
rtl/cluster/lt_prefetch.v
rtl/chk/lt_rr_arb_chk.sv
rtl/chk/lt_prefetch_chk.sv
dv/unit/prefetch/tb_lt_prefetch.sv
