-f rtl/dgf_decode.f
dv/checkers/dgf_decode_chk.sv
dv/checkers/dgf_decode_bind.sv
dv/unit/decode/tb_decode_ref.sv
dv/unit/decode/tb_decode.sv
