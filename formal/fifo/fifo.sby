[tasks]
depth1_pdr depth1
depth3_pdr depth3
depth4_pdr depth4
depth5_pdr depth5

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -G DEPTH=1 --top dgf_fifo_formal dgf_fifo.sv dgf_fifo_formal.sv
depth3: read_slang -G DEPTH=3 --top dgf_fifo_formal dgf_fifo.sv dgf_fifo_formal.sv
depth4: read_slang -G DEPTH=4 --top dgf_fifo_formal dgf_fifo.sv dgf_fifo_formal.sv
depth5: read_slang -G DEPTH=5 --top dgf_fifo_formal dgf_fifo.sv dgf_fifo_formal.sv
prep -top dgf_fifo_formal

[files]
rtl/common/dgf_fifo.sv
formal/fifo/dgf_fifo_formal.sv
