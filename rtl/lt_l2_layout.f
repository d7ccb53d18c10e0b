+incdir+rtl/include
-GNUM_BANKS=1
-GSETS_PER_BANK=64
rtl/common/lt_rst_sync.v
rtl/common/lt_fifo.v
rtl/common/lt_rr_arb.v
rtl/common/lt_secded_enc.v
rtl/common/lt_secded_dec.v
rtl/common/lt_ram_1p.v
rtl/common/lt_ram_1r1w.v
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
rtl/cluster/lt_csr.v
rtl/cluster/lt_csr_counters.v
rtl/cluster/lt_umon.v
rtl/cluster/lt_part_alloc.v
rtl/cluster/lt_part.v
rtl/cluster/lt_prefetch_stream.v
rtl/cluster/lt_prefetch.v
rtl/cluster/lt_ras_scrub.v
rtl/cluster/lt_ras.v
rtl/cluster/lt_ingress.v
rtl/cluster/lt_egress.v
rtl/cluster/lt_snoop_tracker.v
rtl/cluster/lt_fabric.v
rtl/cluster/lt_maint_bank.v
rtl/cluster/lt_maint.v
rtl/lt_l2.v
