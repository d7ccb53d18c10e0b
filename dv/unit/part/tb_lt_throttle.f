+incdir+rtl/include
rtl/common/lt_fifo.v
rtl/common/lt_rr_arb.v
rtl/cluster/lt_part_alloc.v
rtl/cluster/lt_part.v
rtl/chk/lt_rr_arb_chk.sv
rtl/chk/lt_part_chk.sv
rtl/chk/lt_part_alloc_chk.sv
dv/unit/part/tb_lt_throttle.sv
