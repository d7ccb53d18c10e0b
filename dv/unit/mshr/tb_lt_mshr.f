+incdir+rtl/include
rtl/common/lt_rr_arb.v
rtl/bank/lt_mshr_entry.v
rtl/bank/lt_mshr_fabric.v
rtl/bank/lt_replay.v
rtl/bank/lt_mshr.v
rtl/chk/lt_rr_arb_chk.sv
rtl/chk/lt_mshr_chk.sv
dv/unit/mshr/tb_lt_mshr.sv
