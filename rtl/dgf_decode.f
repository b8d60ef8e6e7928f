rtl/pkg/dgf_pkg.sv
rtl/if/dgf_packet_if.sv
rtl/if/dgf_predict_if.sv
rtl/if/dgf_macro_if.sv
rtl/if/dgf_branch_if.sv
rtl/if/dgf_flush_if.sv
rtl/if/dgf_csr_if.sv
rtl/decode/dgf_decode_pkg.sv
rtl/decode/dgf_decode_rvc.sv
rtl/decode/dgf_decode_insn.sv
rtl/decode/dgf_decode_align.sv
rtl/decode/dgf_decode.sv
