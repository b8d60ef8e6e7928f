[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top dgf_sync_formal dgf_sync.sv dgf_sync_formal.sv
prep -top dgf_sync_formal

[files]
rtl/common/dgf_sync.sv
formal/sync/dgf_sync_formal.sv
