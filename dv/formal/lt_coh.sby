[tasks]
bmc
progress
r3_copy
stray
stray_evict
alloc
cover
stray_cover
stray_evict_cover
alloc_cover
state_a state start_a bmc_state
state_b state start_b bmc_state
state_c state start_c bmc_state
state_a_cover state start_a cover_state
state_b_cover state start_b cover_state
state_c_cover state start_c cover_state
state_d state start_d bmc_state
state_d_cover state start_d cover_state
state_e state start_e bmc_state
state_e_cover state start_e cover_state
state_g state start_g bmc_state
state_g_cover state start_g cover_state
state_h state start_h bmc_state
state_h_cover state start_h cover_state
state_alloc state start_f bmc_state
state_alloc_cover state start_f cover_state
state_alloc_fill state start_i bmc_state
state_alloc_fill_cover state start_i cover_state
pref
pref_cover
pref_alloc
pref_alloc_cover
state_p state start_p bmc_state
state_p_cover state start_p cover_state
state_q state start_q bmc_state
state_q_cover state start_q cover_state
state_j state start_j bmc_state
state_j_cover state start_j cover_state
state_k state start_k bmc_state
state_k_cover state start_k cover_state
pdr
kind
pdr_coh pdr_group
pdr_rsp pdr_group
pdr_fab pdr_group
pdr_mask pdr_group
pdr_bank pdr_group

[options]
bmc: mode bmc
progress: mode bmc
r3_copy: mode bmc
stray: mode bmc
stray_evict: mode bmc
alloc: mode bmc
cover: mode cover
stray_cover: mode cover
stray_evict_cover: mode cover
alloc_cover: mode cover
bmc_state: mode bmc
pdr: mode prove
kind: mode prove
pdr_group: mode prove
cover_state: mode cover
pref: mode bmc
pref_cover: mode cover
pref_alloc: mode bmc
pref_alloc_cover: mode cover
bmc: depth 28
progress: depth 59
r3_copy: depth 58
stray: depth 28
stray_evict: depth 62
alloc: depth 31
cover: depth 28
stray_cover: depth 28
stray_evict_cover: depth 62
alloc_cover: depth 31
state_a: depth 18
state_b: depth 18
state_c: depth 16
state_d: depth 16
state_e: depth 18
state_g: depth 16
state_h: depth 16
state_a_cover: depth 15
state_b_cover: depth 16
state_c_cover: depth 10
state_d_cover: depth 12
state_e_cover: depth 15
state_g_cover: depth 12
state_h_cover: depth 12
state_alloc: depth 20
state_alloc_cover: depth 20
state_alloc_fill: depth 16
state_alloc_fill_cover: depth 12
state_j: depth 16
state_j_cover: depth 16
state_k: depth 16
state_k_cover: depth 12
kind: depth 20
pref: depth 28
pref_cover: depth 20
pref_alloc: depth 24
pref_alloc_cover: depth 13
state_p: depth 18
state_p_cover: depth 14
state_q: depth 16
state_q_cover: depth 13
multiclock off

[engines]
bmc: smtbmc --keep-going bitwuzla
cover: smtbmc bitwuzla
stray_cover: smtbmc bitwuzla
stray_evict_cover: smtbmc yices
progress: smtbmc --keep-going yices
r3_copy: smtbmc --keep-going yices
stray: smtbmc --keep-going bitwuzla
stray_evict: smtbmc --keep-going yices
alloc: smtbmc --keep-going bitwuzla
alloc_cover: smtbmc bitwuzla
bmc_state: smtbmc --keep-going yices
cover_state: smtbmc yices
pdr: abc --keep-going pdr
kind: smtbmc yices
pdr_group: abc &get; &scl; &put; --keep-going pdr
pref: smtbmc --keep-going bitwuzla
pref_cover: smtbmc bitwuzla
pref_alloc: smtbmc --keep-going bitwuzla
pref_alloc_cover: smtbmc bitwuzla

[script]
bmc: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top
pdr: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top
kind: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top
pdr_group: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top
cover: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top
progress: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G DIRECTED=1
r3_copy: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G DIRECTED=1
stray: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G STRAY=1
stray_cover: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G STRAY=1
stray_evict: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G STRAY=1 -G STRAY_FROM=40 -G DIRECTED=1 -G DIRTY_EVICT=1
stray_evict_cover: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G STRAY=1 -G STRAY_FROM=40 -G DIRECTED=1 -G DIRTY_EVICT=1
alloc: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G FREE_PART=1
alloc_cover: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G FREE_PART=1
pref: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G PREF_FREE=1
pref_cover: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G PREF_FREE=1
pref_alloc: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G FREE_PART=1 -G PREF_FREE=1
pref_alloc_cover: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G FREE_PART=1 -G PREF_FREE=1
start_a: read_rtlil start_a.il
start_b: read_rtlil start_b.il
start_c: read_rtlil start_c.il
start_d: read_rtlil start_d.il
start_e: read_rtlil start_e.il
start_g: read_rtlil start_g.il
start_h: read_rtlil start_h.il
start_f: read_rtlil start_f.il
start_i: read_rtlil start_i.il
start_p: read_rtlil start_p.il
start_q: read_rtlil start_q.il
start_j: read_rtlil start_j.il
start_k: read_rtlil start_k.il
start_f: cutpoint lt_fv_top/w:u_l2.u_part.part_eff_mask_q %ci1 lt_fv_top/t:* %i
start_i: cutpoint lt_fv_top/w:u_l2.u_part.part_eff_mask_q %ci1 lt_fv_top/t:* %i
start_p: cutpoint lt_fv_top/w:u_l2.pf_fill_valid lt_fv_top/w:u_l2.pf_fill_part lt_fv_top/w:u_l2.pf_fill_addr
start_q: cutpoint lt_fv_top/w:u_l2.pf_fill_valid lt_fv_top/w:u_l2.pf_fill_part lt_fv_top/w:u_l2.pf_fill_addr
~state: prep -top lt_fv_top
alloc: cutpoint lt_fv_top/w:u_l2.u_csr.csr_core_part_q %ci1 lt_fv_top/w:u_l2.u_part.part_eff_mask_q %ci1 %u lt_fv_top/t:* %i
alloc_cover: cutpoint lt_fv_top/w:u_l2.u_csr.csr_core_part_q %ci1 lt_fv_top/w:u_l2.u_part.part_eff_mask_q %ci1 %u lt_fv_top/t:* %i
pref: cutpoint lt_fv_top/w:u_l2.pf_fill_valid lt_fv_top/w:u_l2.pf_fill_part lt_fv_top/w:u_l2.pf_fill_addr
pref_cover: cutpoint lt_fv_top/w:u_l2.pf_fill_valid lt_fv_top/w:u_l2.pf_fill_part lt_fv_top/w:u_l2.pf_fill_addr
pref_alloc: cutpoint lt_fv_top/w:u_l2.u_csr.csr_core_part_q %ci1 lt_fv_top/w:u_l2.u_part.part_eff_mask_q %ci1 %u lt_fv_top/t:* %i
pref_alloc: cutpoint lt_fv_top/w:u_l2.pf_fill_valid lt_fv_top/w:u_l2.pf_fill_part lt_fv_top/w:u_l2.pf_fill_addr
pref_alloc_cover: cutpoint lt_fv_top/w:u_l2.u_csr.csr_core_part_q %ci1 lt_fv_top/w:u_l2.u_part.part_eff_mask_q %ci1 %u lt_fv_top/t:* %i
pref_alloc_cover: cutpoint lt_fv_top/w:u_l2.pf_fill_valid lt_fv_top/w:u_l2.pf_fill_part lt_fv_top/w:u_l2.pf_fill_addr
pdr: chformal -remove lt_fv_top/c:p_progress lt_fv_top/c:p_txn_bound lt_fv_top/c:p_snoop_progress lt_fv_top/c:p_alloc_mask
kind: chformal -remove lt_fv_top/c:p_progress lt_fv_top/c:p_txn_bound lt_fv_top/c:p_snoop_progress lt_fv_top/c:p_alloc_mask
pdr_group: chformal -remove lt_fv_top/c:p_progress lt_fv_top/c:p_txn_bound lt_fv_top/c:p_snoop_progress lt_fv_top/c:p_alloc_mask
pdr_coh: chformal -remove lt_fv_top/c:p_one_response lt_fv_top/c:p_upgrade_ack lt_fv_top/c:p_probe_legal lt_fv_top/c:p_fabric_legal lt_fv_top/c:p_snoop_answer lt_fv_top/c:p_connect lt_fv_top/c:p_fill_ready lt_fv_top/c:p_config_write lt_fv_top/c:p_way_mask lt_fv_top/c:p_bank_prot_quiet
pdr_rsp: chformal -remove lt_fv_top/c:p_single_writer lt_fv_top/c:p_home_view lt_fv_top/c:p_inclusion lt_fv_top/c:p_fabric_legal lt_fv_top/c:p_snoop_answer lt_fv_top/c:p_connect lt_fv_top/c:p_fill_ready lt_fv_top/c:p_config_write lt_fv_top/c:p_way_mask lt_fv_top/c:p_bank_prot_quiet
pdr_fab: chformal -remove lt_fv_top/c:p_single_writer lt_fv_top/c:p_home_view lt_fv_top/c:p_inclusion lt_fv_top/c:p_one_response lt_fv_top/c:p_upgrade_ack lt_fv_top/c:p_probe_legal lt_fv_top/c:p_way_mask lt_fv_top/c:p_bank_prot_quiet
pdr_mask: chformal -remove lt_fv_top/c:p_single_writer lt_fv_top/c:p_home_view lt_fv_top/c:p_inclusion lt_fv_top/c:p_one_response lt_fv_top/c:p_upgrade_ack lt_fv_top/c:p_probe_legal lt_fv_top/c:p_fabric_legal lt_fv_top/c:p_snoop_answer lt_fv_top/c:p_connect lt_fv_top/c:p_fill_ready lt_fv_top/c:p_config_write lt_fv_top/c:p_bank_prot_quiet
pdr_bank: chformal -remove lt_fv_top/c:p_single_writer lt_fv_top/c:p_home_view lt_fv_top/c:p_inclusion lt_fv_top/c:p_one_response lt_fv_top/c:p_upgrade_ack lt_fv_top/c:p_probe_legal lt_fv_top/c:p_fabric_legal lt_fv_top/c:p_snoop_answer lt_fv_top/c:p_connect lt_fv_top/c:p_fill_ready lt_fv_top/c:p_config_write lt_fv_top/c:p_way_mask
~state: memory_map
~state: opt -fast
~state: setundef -undriven -zero
~state: setundef -zero -init
~state: opt_clean
pdr: techmap
pdr: opt -fast
pdr: setundef -zero
pdr_group: techmap
pdr_group: opt -fast
pdr_group: setundef -zero

[files]
rtl ../../rtl
dv/formal/lt_fv_l1.sv lt_fv_l1.sv
dv/formal/lt_fv_home.sv lt_fv_home.sv
dv/formal/lt_fv_top.sv lt_fv_top.sv
state: start_a.il
state: start_b.il
state: start_c.il
state: start_d.il
state: start_e.il
state: start_g.il
state: start_h.il
state: start_f.il
state: start_i.il
state: start_p.il
state: start_q.il
state: start_j.il
state: start_k.il
