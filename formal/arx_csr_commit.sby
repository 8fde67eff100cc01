[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 24

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
prove: read_slang -D FORMAL -I. arx_defs.vh arx_regs.vh arx_sync.v arx_handshake_dst.v arx_csr_rx.v arx_csr_commit_formal.sv --top arx_csr_commit_formal
reach: read_slang -D FORMAL -D REACH -I. arx_defs.vh arx_regs.vh arx_sync.v arx_handshake_dst.v arx_csr_rx.v arx_csr_commit_formal.sv --top arx_csr_commit_formal
prep -top arx_csr_commit_formal

[files]
../rtl/include/arx_defs.vh
../rtl/include/arx_regs.vh
../rtl/common/arx_sync.v
../rtl/common/arx_handshake_dst.v
../rtl/csr/arx_csr_rx.v
arx_csr_commit_formal.sv
