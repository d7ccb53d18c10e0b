# Liberty files of the equivalence proofs
# Sourced by pnr_eq.sh and pnr_eq_routed.sh, which set lib_dir first.

# List the slow-corner cells and the macros, as synthesis reads them, in libs and lib_list
eq_liberty_files() {
  local prefix=$1 group macro lib
  libs=()
  for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
    SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
    libs+=("$lib_dir/asap7sc7p5t_$group")
  done
  for macro in fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
    libs+=("$lib_dir/$macro.lib")
  done
  for lib in "${libs[@]}"; do
    [ -f "$lib" ] || { echo "$prefix: missing Liberty file $lib"; return 1; }
  done
  lib_list=$(printf "'%s', " "${libs[@]}" | sed 's/, $//')
}
