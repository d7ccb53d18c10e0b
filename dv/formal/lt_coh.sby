[tasks]
bmc
progress
r3_copy
alloc
cover
alloc_cover

[options]
bmc: mode bmc
progress: mode bmc
r3_copy: mode bmc
alloc: mode bmc
cover: mode cover
alloc_cover: mode cover
bmc: depth 28
progress: depth 59
r3_copy: depth 58
alloc: depth 31
cover: depth 28
alloc_cover: depth 31
multiclock off

[engines]
bmc: smtbmc --keep-going bitwuzla
cover: smtbmc bitwuzla
alloc_cover: smtbmc bitwuzla
alloc: smtbmc --keep-going bitwuzla
progress: smtbmc --keep-going yices
r3_copy: smtbmc --keep-going yices

[script]
bmc: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top
cover: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top
progress: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G DIRECTED=1
r3_copy: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G DIRECTED=1
alloc: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G FREE_PART=1
alloc_cover: read_slang -f rtl/lt_l2.f -I rtl/include dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top -G FREE_PART=1
prep -top lt_fv_top
alloc: cutpoint lt_fv_top/w:u_l2.u_csr.csr_core_part_q %ci1 lt_fv_top/w:u_l2.u_part.part_eff_mask_q %ci1 %u lt_fv_top/t:* %i
alloc_cover: cutpoint lt_fv_top/w:u_l2.u_csr.csr_core_part_q %ci1 lt_fv_top/w:u_l2.u_part.part_eff_mask_q %ci1 %u lt_fv_top/t:* %i
memory_map
opt -fast
setundef -undriven -zero
setundef -zero -init
opt_clean

[files]
rtl ../../rtl
dv/formal/lt_fv_l1.sv lt_fv_l1.sv
dv/formal/lt_fv_home.sv lt_fv_home.sv
dv/formal/lt_fv_top.sv lt_fv_top.sv
