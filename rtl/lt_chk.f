rtl/chk/lt_hs_chk.sv
rtl/chk/lt_fifo_chk.sv
rtl/chk/lt_rr_arb_chk.sv
rtl/chk/lt_secded_chk.sv
rtl/chk/lt_tagpipe_chk.sv
rtl/chk/lt_dir_chk.sv
rtl/chk/lt_mshr_chk.sv
rtl/chk/lt_data_chk.sv
rtl/chk/lt_evict_chk.sv
rtl/chk/lt_bank_chk.sv
rtl/chk/lt_ingress_chk.sv
rtl/chk/lt_egress_chk.sv
rtl/chk/lt_fabric_chk.sv
rtl/chk/lt_csr_chk.sv
rtl/chk/lt_maint_chk.sv
rtl/chk/lt_ras_chk.sv
rtl/chk/lt_l2_chk.sv
rtl/chk/lt_snoop_tracker_chk.sv
rtl/chk/lt_coh_chk.sv
rtl/chk/lt_alloc_chk.sv
rtl/chk/lt_umon_chk.sv
rtl/chk/lt_part_chk.sv
rtl/chk/lt_prefetch_chk.sv
rtl/chk/lt_part_alloc_chk.sv
