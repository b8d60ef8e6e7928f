# Units over 40,000 cells are laid out by their parts. A part names its top in PNR_TOP_<name> and
# its file list in PNR_LIST_<name>; parameters of any unit go in PNR_PARAMS_<name>.
PNR_UNITS := dgf_fetch dgf_icache dgf_decode dgf_rename dgf_dispatch dgf_intex dgf_fpu \
  dgf_dcache dgf_mmu dgf_l2 dgf_rob

# the L2 at 128 KiB
PNR_PARAMS_dgf_l2 := SETS=256
