# Every unit is laid out whole. A unit's parameters go in PNR_PARAMS_<name>, and a block laid out
# under a name of its own gives its top in PNR_TOP_<name> and its file list in PNR_LIST_<name>.
PNR_UNITS := dgf_fetch dgf_icache dgf_decode dgf_rename dgf_dispatch dgf_issue dgf_intex dgf_fpu \
  dgf_lsu dgf_dcache dgf_mmu dgf_l2 dgf_rob

# the L2 at 128 KiB
PNR_PARAMS_dgf_l2 := SETS=256
