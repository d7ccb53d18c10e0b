+incdir+rtl/include
rtl/common/lt_secded_enc.v
rtl/common/lt_secded_dec.v
rtl/common/lt_ram_1p.v
rtl/common/lt_ram_1r1w.v
rtl/common/lt_fifo.v
rtl/common/lt_rr_arb.v
rtl/bank/lt_tp_rbuf.v
rtl/bank/lt_tp_fill.v
rtl/bank/lt_tp_pref.v
rtl/bank/lt_tp_arb.v
rtl/bank/lt_tp_decide.v
rtl/bank/lt_tp_mnt.v
rtl/bank/lt_tp_req.v
rtl/bank/lt_tp_cpl.v
rtl/bank/lt_tagpipe.v
rtl/bank/lt_dir_probe.v
rtl/bank/lt_dir.v
rtl/bank/lt_mshr_entry.v
rtl/bank/lt_mshr_fabric.v
rtl/bank/lt_replay.v
rtl/bank/lt_mshr.v
rtl/bank/lt_data_enc.v
rtl/bank/lt_data_fix.v
rtl/bank/lt_data.v
rtl/bank/lt_plru.v
rtl/bank/lt_wbb.v
rtl/bank/lt_evict.v
rtl/bank/lt_dir_recover.v
rtl/bank/lt_bank_err.v
rtl/bank/lt_bank.v
rtl/chk/lt_hs_chk.sv
rtl/chk/lt_fifo_chk.sv
rtl/chk/lt_rr_arb_chk.sv
rtl/chk/lt_secded_chk.sv
rtl/chk/lt_mshr_chk.sv
rtl/chk/lt_data_chk.sv
rtl/chk/lt_evict_chk.sv
rtl/chk/lt_tagpipe_chk.sv
rtl/chk/lt_dir_chk.sv
rtl/chk/lt_bank_chk.sv
dv/unit/bank/tb_bank.sv
